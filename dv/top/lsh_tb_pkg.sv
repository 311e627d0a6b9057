// =============================================================================
// lsh_tb_pkg.sv : top-level testbench vectors and shared state
// =============================================================================

// Job indices and descriptor words are full-width ints and words used in part
/* verilator lint_off UNUSEDSIGNAL */
package lsh_tb_pkg;

  // ===========================================================================
  // Sizes and address map
  // ===========================================================================

  localparam int MAX_JOBS = 2560;
  localparam int MAX_CODEWORDS = 1536;
  localparam int COLUMNS = 148;
  localparam int INFO_COLUMNS = 132;
  localparam int MAX_RUNS = 80;
  localparam int MAX_READS = 8;
  localparam int NEIGHBOR_STROBE = 7;
  localparam int RESULT_BYTES = 4224;
  localparam int CRC_BYTES = 4220;
  localparam longint unsigned DATA_BASE = 64'h80_0000_0000;
  localparam longint unsigned JOB_STRIDE = 64'h2000;
  localparam int NO_OFFSET = 9999;

  // read tag {epoch, slot}, the TID of a read command and of its packet
  localparam int TID_SLOT_W = 5;
  localparam int TID_EPOCH_W = 14;
  localparam int SENSE_TID_W = TID_EPOCH_W + TID_SLOT_W;
  localparam int TID_EPOCHS = 1 << TID_EPOCH_W;

  // job flags
  localparam int FLAG_DATA = 0;
  localparam int FLAG_DMA_ERROR = 1;
  localparam int FLAG_RECORD_ERROR = 2;
  localparam int FLAG_OPTIONAL = 3;
  localparam int FLAG_EXPECTED = 4;
  localparam int FLAG_MAY_STOP = 5;
  localparam int FLAG_DECERR = 6;

  // when the NAND model sends the copy of a packet
  localparam int COPY_NONE = 0;
  localparam int COPY_STAGE = 1;
  localparam int COPY_DECODE = 2;
  localparam int COPY_NEXT_STAGE = 3;
  localparam int COPY_RELEASE = 4;

  // a first-pass record bit that may read either way
  localparam int FP_EITHER = 2;

  // ===========================================================================
  // Vectors
  // ===========================================================================

  int num_jobs;
  logic [127:0] job_desc[MAX_JOBS];
  int job_status[MAX_JOBS];
  int job_iters[MAX_JOBS];
  int job_stage[MAX_JOBS];
  int job_decodes[MAX_JOBS];
  int job_stalls[MAX_JOBS];
  int job_fp_ran[MAX_JOBS];
  int job_fp_decoded[MAX_JOBS];
  int job_codeword[MAX_JOBS];
  int job_flags[MAX_JOBS];
  int job_reads[MAX_JOBS];
  int dup_run[MAX_JOBS];
  int dup_strobe[MAX_JOBS];
  int dup_copy[MAX_JOBS];
  int malformed_run[MAX_JOBS];
  int malformed_strobe[MAX_JOBS];
  int malformed_beats[MAX_JOBS];
  int copy_run[MAX_JOBS];
  int copy_strobe[MAX_JOBS];
  int copy_mode[MAX_JOBS];
  int late_run[MAX_JOBS];
  int late_strobe[MAX_JOBS];
  int late_delay[MAX_JOBS];
  int read_offset[MAX_JOBS][MAX_RUNS][MAX_READS];
  int neighbor_page[MAX_JOBS][MAX_RUNS];
  int neighbor_ptype[MAX_JOBS][MAX_RUNS];
  logic [2047:0] cells[MAX_CODEWORDS*COLUMNS];
  logic [255:0] expected_data[MAX_JOBS*INFO_COLUMNS];
  logic [255:0] original_data[MAX_JOBS*INFO_COLUMNS];

  // rebuild record fields, and the (channel, die) of each member run as
  // 16 channel + die, keyed by MAX_RUNS job + run; a job's forbidden places
  // are keyed by 256 job + place
  int job_members[MAX_JOBS];
  int job_mdecodes[MAX_JOBS];
  int job_restarted[MAX_JOBS];
  bit job_rebuild_differs[MAX_JOBS];
  int member_run_place[int];
  bit forbidden_place[int];
  bit rebuild_vectors;

  // page map: cells row and wordline of every page the NAND model holds
  int page_row[longint unsigned];
  int page_wordline[longint unsigned];

  // ===========================================================================
  // Shared state
  // ===========================================================================

  // stimulus settings
  int backpressure;
  int nand_latency_min;
  int nand_latency_max;
  bit job_hold[MAX_JOBS];

  // descriptor source queue
  int desc_queue[MAX_JOBS];
  int desc_head;
  int desc_tail;
  bit job_sent[MAX_JOBS];
  int required_sent;
  int queue_outstanding[32];
  int queue_limit;

  // progress seen by the models
  longint cycle;
  int reads_seen[MAX_JOBS];
  int member_reads_seen[MAX_JOBS];
  bit record_landed[MAX_JOBS];
  bit data_written[MAX_JOBS];
  int data_bursts_open[MAX_JOBS];
  longint last_record_cycle;

  // ring as programmed
  longint unsigned ring_base;
  int ring_size_log2;

  // events seen inside the block by the probe, as cycles, -1 before
  longint admit_cycle[MAX_JOBS];
  longint result_cycle[MAX_JOBS];
  longint unload_cycle[MAX_JOBS];
  bit probe_present = 1'b0;

  // pops from a ready list, hand-overs to an engine and stops, as cycles
  // seen in the scheduler by the stop probe, -1 before
  longint pop_cycle[MAX_JOBS];
  longint handover_cycle[MAX_JOBS];
  longint stop_cycle[MAX_JOBS];
  bit popped_first_pass[MAX_JOBS];
  bit stop_probe_present = 1'b0;

  // offers held through reset and its two release edges: a descriptor (a
  // job index, -1 for none) and a SLVERR write response
  int desc_reset_offer = -1;
  bit b_reset_offer = 1'b0;

  // jobs that must see no further read command or record
  bit job_void[MAX_JOBS];
  int void_reads[MAX_JOBS];

  // upset requests (1 slot phase while sensing, 2 stage-issue state while sending)
  int upset_request;
  int upset_slot;
  bit upset_present = 1'b0;
  bit rcmd_hold;

  // storage faults (1 buffer parity on the next load, 2 both write-pointer copies of a queue)
  int inject_request;
  int inject_queue;
  bit inject_present = 1'b0;

  // stale packet request to the NAND model
  bit stale_request;
  logic [SENSE_TID_W-1:0] stale_tid;

  // packet copies: released by the program, and sent by the NAND model
  bit copy_release[MAX_JOBS];
  int copies_sent[MAX_JOBS];

  int errors;

  // ===========================================================================
  // Random streams
  // ===========================================================================

  function automatic int unsigned next_random(ref int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic int unsigned random_range(ref int unsigned state, input int unsigned low,
                                               input int unsigned high);
    if (high <= low) return low;
    return low + next_random(state) % (high - low + 1);
  endfunction

  // percent chance of a stall cycle at each backpressure level
  function automatic bit stall(ref int unsigned state);
    int unsigned roll;
    roll = next_random(state) % 100;
    case (backpressure)
      0: return 1'b0;
      1: return roll < 25;
      2: return roll < 60;
      default: return roll < 85;
    endcase
  endfunction

  // ===========================================================================
  // Descriptor fields
  // ===========================================================================

  function automatic longint unsigned desc_dest(int job);
    return longint'(job_desc[job][127:88]);
  endfunction

  function automatic longint unsigned desc_key(logic [127:0] desc);
    // channel, die, block, page, codeword and page type
    return {22'd0, desc[35:32], desc[39:36], desc[55:40], desc[67:56], desc[71:68], desc[13:12]};
  endfunction

  function automatic longint unsigned page_key(int channel, int die, int block, int page, int cw,
                                               int ptype);
    return {22'd0, 4'(channel), 4'(die), 16'(block), 12'(page), 4'(cw), 2'(ptype)};
  endfunction

  function automatic int desc_queue_of(int job);
    return int'(job_desc[job][8:4]);
  endfunction

  function automatic bit desc_rebuild(int job);
    return job_desc[job][15];
  endfunction

  // (channel, die) of a job's stage run as 16 channel + die
  function automatic int run_place(int job, int run);
    if (member_run_place.exists(job * MAX_RUNS + run)) return member_run_place[job*MAX_RUNS+run];
    return 16 * int'(job_desc[job][35:32]) + int'(job_desc[job][39:36]);
  endfunction

  function automatic bit member_run(int job, int run);
    return member_run_place.exists(job * MAX_RUNS + run);
  endfunction

  // ===========================================================================
  // Loading
  // ===========================================================================

  function automatic void load_vectors(string dir);
    int file;
    int count;
    int job;
    int run;
    int strobe;
    int offset;
    string path;

    for (int j = 0; j < MAX_JOBS; j++) begin
      for (int r = 0; r < MAX_RUNS; r++) begin
        for (int s = 0; s < MAX_READS; s++) read_offset[j][r][s] = NO_OFFSET;
        neighbor_page[j][r] = -1;
        neighbor_ptype[j][r] = -1;
      end
      job_hold[j] = 1'b0;
      job_fp_ran[j] = 0;
      job_fp_decoded[j] = 0;
      job_sent[j] = 1'b0;
      job_void[j] = 1'b0;
      void_reads[j] = 0;
      reads_seen[j] = 0;
      member_reads_seen[j] = 0;
      job_members[j] = 0;
      job_mdecodes[j] = 0;
      job_restarted[j] = 0;
      job_rebuild_differs[j] = 1'b0;
      record_landed[j] = 1'b0;
      data_written[j] = 1'b0;
      data_bursts_open[j] = 0;
      admit_cycle[j] = -1;
      result_cycle[j] = -1;
      unload_cycle[j] = -1;
      pop_cycle[j] = -1;
      handover_cycle[j] = -1;
      stop_cycle[j] = -1;
      popped_first_pass[j] = 1'b0;
      copy_run[j] = -1;
      copy_strobe[j] = 0;
      copy_mode[j] = COPY_NONE;
      late_run[j] = -1;
      late_strobe[j] = 0;
      late_delay[j] = 0;
      copy_release[j] = 1'b0;
      copies_sent[j] = 0;
    end

    path = {dir, "/jobs.txt"};
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    count = $fscanf(file, "%d", num_jobs);
    if (count != 1 || num_jobs > MAX_JOBS) $fatal(1, "bad job count in %s", path);
    for (int n = 0; n < num_jobs; n++) begin
      count = $fscanf(
          file,
          "%d %h %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          job,
          job_desc[n],
          job_status[n],
          job_iters[n],
          job_stage[n],
          job_decodes[n],
          job_codeword[n],
          job_flags[n],
          job_reads[n],
          dup_run[n],
          dup_strobe[n],
          dup_copy[n],
          malformed_run[n],
          malformed_strobe[n],
          malformed_beats[n],
          job_stalls[n]
      );
      if (count != 16 || job != n) $fatal(1, "bad line for job %0d in %s", n, path);
    end
    $fclose(file);

    path = {dir, "/reads.txt"};
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    forever begin
      count = $fscanf(file, "%d %d %d %d", job, run, strobe, offset);
      if (count != 4 || job < 0) break;
      read_offset[job][run][strobe] = offset;
    end
    $fclose(file);

    path = {dir, "/neighbor.txt"};
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    forever begin
      int page;
      int ptype;
      count = $fscanf(file, "%d %d %d %d", job, run, page, ptype);
      if (count != 4) $fatal(1, "bad line in %s", path);
      if (job < 0) break;
      if (job >= num_jobs || run >= MAX_RUNS)
        $fatal(1, "neighbor read of job %0d run %0d out of range in %s", job, run, path);
      neighbor_page[job][run]  = page;
      neighbor_ptype[job][run] = ptype;
    end
    $fclose(file);

    page_row.delete();
    page_wordline.delete();
    path = {dir, "/pages.txt"};
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    forever begin
      int fields[8];
      count = $fscanf(file, "%d %d %d %d %d %d %d %d", fields[0], fields[1], fields[2], fields[3],
                      fields[4], fields[5], fields[6], fields[7]);
      if (count != 8) $fatal(1, "bad line in %s", path);
      if (fields[0] < 0) break;
      if (fields[7] >= MAX_CODEWORDS) $fatal(1, "cells row %0d out of range in %s", fields[7], path);
      page_row[page_key(fields[0], fields[1], fields[2], fields[3], fields[4], fields[5])] =
          fields[7];
      page_wordline[page_key(fields[0], fields[1], fields[2], fields[3], fields[4], fields[5])] =
          fields[6];
    end
    $fclose(file);

    path = {dir, "/copies.txt"};
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    forever begin
      int copy_values[6];
      count = $fscanf(file, "%d %d %d %d %d %d %d", job, copy_values[0], copy_values[1],
                      copy_values[2], copy_values[3], copy_values[4], copy_values[5]);
      if (count != 7) $fatal(1, "bad line in %s", path);
      if (job < 0) break;
      if (job >= num_jobs) $fatal(1, "copy for job %0d of %0d in %s", job, num_jobs, path);
      copy_run[job] = copy_values[0];
      copy_strobe[job] = copy_values[1];
      copy_mode[job] = copy_values[2];
      late_run[job] = copy_values[3];
      late_strobe[job] = copy_values[4];
      late_delay[job] = copy_values[5];
    end
    $fclose(file);

    load_rebuild(dir);

    $readmemh({dir, "/cells.hex"}, cells);
    $readmemh({dir, "/data.hex"}, expected_data);
    $readmemh({dir, "/orig.hex"}, original_data);
  endfunction

  // Rebuild fields and member runs, written only for tests with rebuild jobs
  function automatic void load_rebuild(string dir);
    int file;
    int count;
    int job;
    int values[4];
    string path;

    member_run_place.delete();
    forbidden_place.delete();
    path = {dir, "/rebuild.txt"};
    file = $fopen(path, "r");
    rebuild_vectors = file != 0;
    if (file == 0) begin
      for (int n = 0; n < num_jobs; n++)
        if (desc_rebuild(n)) $fatal(1, "job %0d asks for a rebuild and %s is missing", n, path);
      return;
    end
    forever begin
      count = $fscanf(file, "%d %d %d %d %d", job, values[0], values[1], values[2], values[3]);
      if (count != 5) $fatal(1, "bad line in %s", path);
      if (job < 0) break;
      if (job >= num_jobs) $fatal(1, "rebuild fields for job %0d of %0d in %s", job, num_jobs, path);
      job_members[job] = values[0];
      job_mdecodes[job] = values[1];
      job_restarted[job] = values[2];
      job_rebuild_differs[job] = values[3] != 0;
    end
    $fclose(file);

    path = {dir, "/members.txt"};
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    forever begin
      count = $fscanf(file, "%d %d %d %d", job, values[0], values[1], values[2]);
      if (count != 4) $fatal(1, "bad line in %s", path);
      if (job < 0) break;
      if (job >= num_jobs || values[0] >= MAX_RUNS)
        $fatal(1, "member run %0d of job %0d out of range in %s", values[0], job, path);
      if (values[0] < 0) forbidden_place[256*job+16*values[1]+values[2]] = 1'b1;
      else member_run_place[job*MAX_RUNS+values[0]] = 16 * values[1] + values[2];
    end
    $fclose(file);
  endfunction

endpackage
