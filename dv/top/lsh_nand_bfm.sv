// =============================================================================
// lsh_nand_bfm.sv : NAND channel model answering reads from cell voltages
// =============================================================================

// Models keep their bookkeeping in blocking variables, updated in clock order
/* verilator lint_off BLKSEQ */
// Random streams are passed by reference, which lint counts as unused
/* verilator lint_off UNUSEDSIGNAL */

module lsh_nand_bfm
  import lsh_tb_pkg::*;
#(
    parameter int unsigned SEED = 32'h1234_5678
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [           63:0] rcmd_tdata,
    input  logic [SENSE_TID_W-1:0] rcmd_tid,
    input  logic                   rcmd_tvalid,
    output logic                   rcmd_tready,
    output logic [          255:0] sense_tdata,
    output logic [SENSE_TID_W-1:0] sense_tid,
    output logic [            2:0] sense_tuser,
    output logic                   sense_tlast,
    output logic                   sense_tvalid,
    input  logic                   sense_tready
);

  // ===========================================================================
  // Pending reads
  // ===========================================================================

  localparam int MAX_PENDING = 1024;
  localparam int NUM_SLOTS = 32;

  // a copy sent in the decode leaves time for the load to finish first
  localparam int DECODE_COPY_DELAY = 400;

  typedef struct {
    int                     job;
    int                     run;
    int                     strobe;
    int                     offset;
    int                     codeword;
    logic [SENSE_TID_W-1:0] tag;
    longint                 ready_cycle;
    bit                     copy;
  } read_t;

  read_t pending[MAX_PENDING];
  int pending_count;
  int unsigned random_state;
  int unsigned sense_random;
  int key_job[longint unsigned];
  int member_key_job[longint unsigned];
  int member_reads_total;
  int member_neighbor_reads_total;
  int job_run[MAX_JOBS];
  int job_last_strobe[MAX_JOBS];
  int job_epoch[MAX_JOBS];
  int job_slot[MAX_JOBS];
  int job_outstanding[MAX_JOBS];
  bit job_restart[MAX_JOBS];
  bit job_epoch_skip[MAX_JOBS];
  int slot_owner[NUM_SLOTS];
  int slot_first_job[NUM_SLOTS];
  int packets_sent;
  longint job_last_packet[MAX_JOBS];

  // strobes of each run's packets, four bits each, in the order their first
  // beats crossed the port
  logic [31:0] run_strobes[MAX_JOBS][MAX_RUNS];
  int run_packets[MAX_JOBS][MAX_RUNS];

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random_state  = (SEED ^ (seed * 32'd2654435761)) | 32'h1;
    sense_random  = (SEED ^ (seed * 32'd40503)) | 32'h2;
    pending_count = 0;
    packets_sent  = 0;
    member_reads_total = 0;
    member_neighbor_reads_total = 0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_owner[s] = -1;
      slot_first_job[s] = -1;
    end
  end

  function automatic void build_map();
    logic [127:0] desc;
    key_job.delete();
    member_key_job.delete();
    for (int j = 0; j < num_jobs; j++) begin
      job_run[j] = -1;
      job_last_strobe[j] = -1;
      job_epoch[j] = -1;
      job_slot[j] = -1;
      job_outstanding[j] = 0;
      job_restart[j] = 1'b0;
      job_epoch_skip[j] = 1'b0;
      job_last_packet[j] = 0;
      for (int r = 0; r < MAX_RUNS; r++) begin
        run_strobes[j][r] = '0;
        run_packets[j][r] = 0;
      end
      if (job_codeword[j] >= 0) key_job[desc_key(job_desc[j])] = j;
      desc = job_desc[j];
      for (int r = 0; r < MAX_RUNS; r++) begin
        if (member_run(j, r))
          member_key_job[page_key(
              run_place(j, r) / 16,
              run_place(j, r) % 16,
              int'(desc[55:40]),
              int'(desc[67:56]),
              int'(desc[71:68]),
              int'(desc[13:12])
          )] = j;
      end
    end
  endfunction

  function automatic void clear_slots();
    for (int s = 0; s < NUM_SLOTS; s++) slot_owner[s] = -1;
  endfunction

  // ===========================================================================
  // Page map
  // ===========================================================================

  function automatic int last_strobe(int job, int run);
    int last;
    last = -1;
    for (int s = 0; s < MAX_READS; s++) if (read_offset[job][run][s] != NO_OFFSET) last = s;
    return last;
  endfunction

  function automatic int last_victim_strobe(int job, int run);
    int last;
    last = -1;
    for (int s = 0; s < NEIGHBOR_STROBE; s++) if (read_offset[job][run][s] != NO_OFFSET) last = s;
    return last;
  endfunction

  // Cells row of a page, from the page map or the page of a job, -1 for none
  function automatic int page_cells(longint unsigned key);
    if (page_row.exists(key)) return page_row[key];
    if (key_job.exists(key)) return job_codeword[key_job[key]];
    return -1;
  endfunction

  // Cells row that the model expects a neighbor read of a job's run to sense
  function automatic int neighbor_cells(int job, int run);
    logic [127:0] desc;
    if (run < 0 || run >= MAX_RUNS || neighbor_page[job][run] < 0) return -1;
    desc = job_desc[job];
    return page_cells(page_key(int'(desc[35:32]), int'(desc[39:36]), int'(desc[55:40]),
                               neighbor_page[job][run], int'(desc[71:68]),
                               neighbor_ptype[job][run]));
  endfunction

  // ===========================================================================
  // Read commands
  // ===========================================================================

  function automatic void accept_command(logic [63:0] command, logic [SENSE_TID_W-1:0] tid);
    longint unsigned key;
    int job;
    int strobe;
    int offset;
    int expected;
    int slot;
    int epoch;
    read_t read;

    key = {
      22'd0,
      command[3:0],
      command[7:4],
      command[23:8],
      command[35:24],
      command[39:36],
      command[41:40]
    };
    strobe = int'(command[44:42]);
    offset = int'($signed(command[52:45]));
    slot = int'(tid[TID_SLOT_W-1:0]);
    epoch = int'(tid[TID_SLOT_W+:TID_EPOCH_W]);
    if (command[63:53] != '0) begin
      $error("read command with reserved bits set: %h", command);
      errors++;
    end
    // a neighbor read names its aggressor page, so it is matched by its slot
    if (strobe == NEIGHBOR_STROBE) begin
      job = slot_owner[slot];
      if (job < 0 || job_slot[job] != slot) begin
        $error("neighbor read in slot %0d, which no job holds: %h", slot, command);
        errors++;
        return;
      end
    end else if (member_key_job.exists(key) && slot_owner[slot] == member_key_job[key] &&
                 job_slot[member_key_job[key]] == slot) begin
      // a member read names another die, so it is matched by its slot
      job = member_key_job[key];
    end else begin
      if (!key_job.exists(key)) begin
        if (slot_owner[slot] >= 0 &&
            forbidden_place.exists(256 * slot_owner[slot] + 16 * int'(command[3:0]) + int'(command[7:4])))
          $error("job %0d read channel %0d die %0d of a stripe map it cannot use: %h",
                 slot_owner[slot], command[3:0], command[7:4], command);
        else $error("read command for an address no job holds: %h", command);
        errors++;
        return;
      end
      job = key_job[key];
    end
    reads_seen[job]++;

    // stage order: hard read first, strobes in index order, the neighbor read last
    if (strobe == NEIGHBOR_STROBE) begin
      if (job_run[job] < 0 || job_run[job] >= MAX_RUNS ||
          job_last_strobe[job] != last_victim_strobe(job, job_run[job]) ||
          job_last_strobe[job] < 0 || epoch != job_epoch[job]) begin
        $error("job %0d neighbor read with epoch %0d after strobe %0d epoch %0d", job, epoch,
               job_last_strobe[job], job_epoch[job]);
        errors++;
      end
    end else if (strobe == 0) begin
      // a stage restarted after a control fault reads the same offsets again
      if (job_restart[job]) job_restart[job] = 1'b0;
      else job_run[job]++;
      if (job_run[job] > 0 && job_last_strobe[job] >= 0 &&
          epoch != ((job_epoch[job] + 1) % TID_EPOCHS) &&
          !(job_epoch_skip[job] && epoch == ((job_epoch[job] + 2) % TID_EPOCHS))) begin
        $error("job %0d stage run %0d uses epoch %0d after epoch %0d", job, job_run[job], epoch,
               job_epoch[job]);
        errors++;
      end
      job_epoch[job] = epoch;
      job_epoch_skip[job] = 1'b0;
    end else if (strobe != job_last_strobe[job] + 1 || epoch != job_epoch[job]) begin
      $error("job %0d read with strobe %0d epoch %0d after strobe %0d epoch %0d", job, strobe,
             epoch, job_last_strobe[job], job_epoch[job]);
      errors++;
    end
    job_last_strobe[job] = strobe;

    // every read of a run names the die of the run, the job's own or a member's
    if (job_run[job] >= 0 && job_run[job] < MAX_RUNS) begin
      if (member_run(job, job_run[job])) begin
        member_reads_seen[job]++;
        member_reads_total++;
        if (strobe == NEIGHBOR_STROBE) member_neighbor_reads_total++;
      end
      if (16 * int'(command[3:0]) + int'(command[7:4]) != run_place(job, job_run[job])) begin
        $error("job %0d run %0d reads channel %0d die %0d, the model reads channel %0d die %0d",
               job, job_run[job], command[3:0], command[7:4], run_place(job, job_run[job]) / 16,
               run_place(job, job_run[job]) % 16);
        errors++;
      end
    end

    // neighbor read fields against the model's page and page type
    if (strobe == NEIGHBOR_STROBE && job_run[job] >= 0 && job_run[job] < MAX_RUNS) begin
      if (16 * int'(command[3:0]) + int'(command[7:4]) != run_place(job, job_run[job]) ||
          command[23:8] != job_desc[job][55:40] || command[39:36] != job_desc[job][71:68]) begin
        $error("job %0d neighbor read leaves its channel, die, block or codeword: %h", job,
               command);
        errors++;
      end else if (neighbor_page[job][job_run[job]] < 0) begin
        $error("job %0d run %0d neighbor read of page %0d type %0d, the model expects none", job,
               job_run[job], command[35:24], command[41:40]);
        errors++;
      end else if (int'(command[35:24]) != neighbor_page[job][job_run[job]] ||
                   int'(command[41:40]) != neighbor_ptype[job][job_run[job]]) begin
        $error("job %0d run %0d neighbor read of page %0d type %0d, expected page %0d type %0d",
               job, job_run[job], command[35:24], command[41:40],
               neighbor_page[job][job_run[job]], neighbor_ptype[job][job_run[job]]);
        errors++;
      end else if (page_cells(key) < 0) begin
        $error("job %0d neighbor read of page %0d type %0d, which the NAND model does not hold",
               job, command[35:24], command[41:40]);
        errors++;
      end
    end

    // slot ownership
    if (job_slot[job] < 0) begin
      if (slot_owner[slot] >= 0 && slot_owner[slot] != job) begin
        if (!record_landed[slot_owner[slot]] || job_outstanding[slot_owner[slot]] != 0) begin
          $error("job %0d given slot %0d while job %0d still holds it", job, slot,
                 slot_owner[slot]);
          errors++;
        end
      end
      slot_owner[slot] = job;
      job_slot[job] = slot;
      if (slot_first_job[slot] < 0) slot_first_job[slot] = job;
    end else if (job_slot[job] != slot) begin
      $error("job %0d moved from slot %0d to slot %0d", job, job_slot[job], slot);
      errors++;
    end

    // offset against the model walk
    if (job_run[job] < 0 || job_run[job] >= MAX_RUNS || strobe >= MAX_READS) begin
      $error("job %0d read outside the model walk: run %0d strobe %0d", job, job_run[job], strobe);
      errors++;
      return;
    end
    expected = read_offset[job][job_run[job]][strobe];
    if (expected == NO_OFFSET) begin
      $error("job %0d issued read run %0d strobe %0d that the model does not expect", job,
             job_run[job], strobe);
      errors++;
    end else if (expected != offset) begin
      $error("job %0d run %0d strobe %0d offset %0d, expected %0d", job, job_run[job], strobe,
             offset, expected);
      errors++;
    end

    if (pending_count >= MAX_PENDING) $fatal(1, "NAND model pending list overflow");
    read.job = job;
    read.run = job_run[job];
    read.strobe = strobe;
    read.offset = offset;
    read.codeword = job_codeword[job];
    if (strobe == NEIGHBOR_STROBE && page_cells(key) >= 0) read.codeword = page_cells(key);
    if (strobe != NEIGHBOR_STROBE && member_run(job, job_run[job])) begin
      read.codeword = page_cells(key);
      if (read.codeword < 0) begin
        $error("job %0d member read of a page the NAND model does not hold: %h", job, command);
        errors++;
        read.codeword = 0;
      end
    end
    read.tag = tid;
    read.ready_cycle = cycle +
        longint'(random_range(random_state, nand_latency_min, nand_latency_max));
    read.copy = 1'b0;

    // one read held back behind the rest of its stage
    if (job_run[job] == late_run[job] && strobe == late_strobe[job])
      read.ready_cycle += longint'(late_delay[job]);

    // a second packet of the same read, sent when its mode allows
    if (copy_mode[job] != COPY_NONE && job_run[job] == copy_run[job] &&
        strobe == copy_strobe[job]) begin
      if (pending_count >= MAX_PENDING - 1) $fatal(1, "NAND model pending list overflow");
      pending[pending_count] = read;
      pending[pending_count].copy = 1'b1;
      pending_count++;
    end

    // a mislabelled copy of another strobe replaces this read
    if (job_run[job] == dup_run[job] && strobe == dup_strobe[job]) begin
      read.strobe = dup_copy[job];
      read.offset = read_offset[job][job_run[job]][dup_copy[job]];
      read.codeword = job_codeword[job];
      if (dup_copy[job] == NEIGHBOR_STROBE && neighbor_cells(job, job_run[job]) >= 0)
        read.codeword = neighbor_cells(job, job_run[job]);
    end
    pending[pending_count] = read;
    pending_count++;
    job_outstanding[job]++;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcmd_tready <= !rcmd_hold;
    end else begin
      if (rcmd_tvalid && rcmd_tready) accept_command(rcmd_tdata, rcmd_tid);
      rcmd_tready <= !rcmd_hold && !stall(random_state);
    end
  end

  // ===========================================================================
  // Sense packets
  // ===========================================================================

  function automatic logic [255:0] sense_column(int codeword, int column, int offset);
    logic [2047:0] volts;
    logic [ 255:0] bits;
    volts = cells[codeword*COLUMNS+column];
    for (int z = 0; z < 256; z++) bits[z] = int'($signed(volts[8*z+:8])) < offset;
    return bits;
  endfunction

  function automatic int pick_ready();
    int candidates[$];
    for (int n = 0; n < pending_count; n++) begin
      if (pending[n].ready_cycle <= cycle && !job_hold[pending[n].job] &&
          (!pending[n].copy || copy_due(pending[n])))
        candidates.push_back(n);
    end
    if (candidates.size() == 0) return -1;
    return candidates[random_range(sense_random, 0, candidates.size()-1)];
  endfunction

  read_t current;
  int current_beat;
  int current_beats;
  bit current_active;
  bit current_stale;

  // ===========================================================================
  // Copies
  // ===========================================================================

  function automatic bit original_waiting(int job, int run, int strobe, bit any_strobe);
    for (int n = 0; n < pending_count; n++) begin
      if (!pending[n].copy && pending[n].job == job && pending[n].run == run &&
          (any_strobe || pending[n].strobe == strobe))
        return 1'b1;
    end
    return current_active && !current_stale && !current.copy && current.job == job &&
        current.run == run && (any_strobe || current.strobe == strobe);
  endfunction

  function automatic bit stage_issued(int job, int run);
    return job_run[job] > run || (job_run[job] == run && job_last_strobe[job] == last_strobe(job, run));
  endfunction

  function automatic bit copy_due(read_t read);
    case (copy_mode[read.job])
      COPY_STAGE: return !original_waiting(read.job, read.run, read.strobe, 1'b0);
      COPY_DECODE:
      return stage_issued(read.job, read.run) && !original_waiting(read.job, read.run, 0, 1'b1) &&
          cycle >= job_last_packet[read.job] + DECODE_COPY_DELAY;
      COPY_NEXT_STAGE: return job_run[read.job] > read.run;
      COPY_RELEASE: return copy_release[read.job];
      default: return 1'b0;
    endcase
  endfunction

  task automatic drive_beat();
    if (current_stale) sense_tdata <= {8{next_random(sense_random)}};
    else if (current_beat < COLUMNS)
      sense_tdata <= sense_column(current.codeword, current_beat, current.offset);
    else sense_tdata <= {8{next_random(sense_random)}};
    sense_tid   <= current.tag;
    sense_tuser <= 3'(current.strobe);
    sense_tlast <= current_beat == current_beats - 1;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sense_tvalid <= 1'b0;
      sense_tlast <= 1'b0;
      sense_tdata <= '0;
      sense_tid <= '0;
      sense_tuser <= '0;
      current_active = 1'b0;
      pending_count  = 0;
      for (int j = 0; j < num_jobs; j++) job_outstanding[j] = 0;
    end else if (!(sense_tvalid && !sense_tready)) begin
      // beat taken
      if (sense_tvalid) begin
        if (current_beat == 0 && !current_stale && !current.copy) packet_crossed(current);
        current_beat++;
        if (current_beat == current_beats) begin
          current_active = 1'b0;
          packets_sent++;
          if (current.copy) begin
            copies_sent[current.job]++;
          end else if (!current_stale) begin
            job_outstanding[current.job]--;
            job_last_packet[current.job] = cycle;
          end
        end
      end

      // next packet
      if (!current_active) start_packet();

      // next beat, with random gaps
      if (current_active && !stall(sense_random)) begin
        drive_beat();
        sense_tvalid <= 1'b1;
      end else begin
        sense_tvalid <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Packet order
  // ===========================================================================

  function automatic void packet_crossed(read_t read);
    int count;
    if (read.run < 0 || read.run >= MAX_RUNS) return;
    count = run_packets[read.job][read.run];
    if (count < 8) run_strobes[read.job][read.run][4*count+:4] = 4'(read.strobe);
    run_packets[read.job][read.run] = count + 1;
  endfunction

  // Place of the neighbor packet among the packets of one run: first, between or last
  function automatic void check_neighbor_place(int job, int run, string place);
    int reads;
    int count;
    int position;
    int neighbors;
    bit placed;
    string order;
    if (job < 0 || job >= num_jobs || run < 0 || run >= MAX_RUNS)
      $fatal(1, "neighbor packet place asked for job %0d run %0d", job, run);
    reads = 0;
    for (int s = 0; s < MAX_READS; s++) if (read_offset[job][run][s] != NO_OFFSET) reads++;
    count = run_packets[job][run];
    position = -1;
    neighbors = 0;
    order = "";
    for (int n = 0; n < count && n < 8; n++) begin
      order = {order, $sformatf(" %0d", run_strobes[job][run][4*n+:4])};
      if (int'(run_strobes[job][run][4*n+:4]) == NEIGHBOR_STROBE) begin
        position = n;
        neighbors++;
      end
    end
    case (place)
      "first":   placed = position == 0;
      "between": placed = position > 0 && position < count - 1;
      "last":    placed = position == count - 1;
      default:   $fatal(1, "unknown neighbor packet place %s", place);
    endcase
    $display("job %0d run %0d: packets crossed the sense port with strobes%s", job, run, order);
    if (count != reads || neighbors != 1 || !placed) begin
      $error("job %0d run %0d: %0d packets of %0d reads, %0d of strobe %0d, neighbor not %s", job,
             run, count, reads, neighbors, NEIGHBOR_STROBE, place);
      errors++;
    end
  endfunction

  function automatic void start_packet();
    int index;
    if (stale_request) begin
      current = '{
          job: -1,
          run: 0,
          strobe: 0,
          offset: 0,
          codeword: 0,
          tag: stale_tid,
          ready_cycle: 0,
          copy: 1'b0
      };
      current_stale = 1'b1;
      current_beats = COLUMNS;
      current_beat = 0;
      current_active = 1'b1;
      stale_request = 1'b0;
      return;
    end
    index = pick_ready();
    if (index < 0) return;
    current = pending[index];
    pending[index] = pending[pending_count-1];
    pending_count--;
    current_stale = 1'b0;
    current_beat  = 0;
    current_beats = COLUMNS;
    if (current.run == malformed_run[current.job] && current.strobe == malformed_strobe[current.job])
      current_beats = malformed_beats[current.job];
    current_active = 1'b1;
  endfunction

endmodule
