#!/usr/bin/env python3
# =============================================================================
# equiv.py : equivalence proofs of surviving mutants
# =============================================================================
"""Prove a mutant equivalent to the source RTL with eqy.

Example:
    dv/mutants/equiv.py --ids 007 --work-dir build/equiv
"""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run  # noqa: E402  pylint: disable=wrong-import-position

# =============================================================================
# Proof setups
# =============================================================================

COMMON_LIST = "rtl/common/common.f"
RAM_WRAPPERS = ["rtl/common/lsh_ram_1rw.sv", "rtl/common/lsh_ram_1r1w.sv"]
RETRY_SUBMODULES = [
    "rtl/retry/lsh_retry_slot.sv",
    "rtl/retry/lsh_retry_issue.sv",
    "rtl/retry/lsh_retry_hcache.sv",
]

# Macros and the unchanged submodules named in "boxes" are read as black
# boxes, so their pins are cut points that both sides share. Every register
# named in "nomatch" stays inside its partition, which the proof then covers
# sequentially. A payload named in "qualify" is compared only while its valid
# is set, through a generated view of the unit. A "package" entry sets
# parameters of lsh_pkg on both sides, so the same RTL is proved at a reduced
# size.
SETUPS = {
    "007": {
        "top": "lsh_intake",
        "list": "rtl/intake/intake.f",
        "boxes": [],
        "qualify": {"intake_regs_event_valid": "intake_regs_event"},
        "nomatch": ["*event_valid_q*", "*event_q*", "*event_slot_q*", "*event_code_q*",
                    "*intake_regs_event*"],
        "script": [],
    },
    "012": {
        "top": "lsh_output",
        "list": "rtl/output/output.f",
        "boxes": [
            "rtl/output/lsh_output_fifo.sv",
            "rtl/output/lsh_crc32c.sv",
            "rtl/output/lsh_output_stage.sv",
            "rtl/output/lsh_output_records.sv",
        ],
        "qualify": {},
        "nomatch": ["*writer_output_done_jid*", "*writer_output_done_valid*"],
        "script": [],
    },
    "013": {
        "top": "lsh_dec_unload",
        "list": "rtl/engine/engine.f",
        "boxes": [],
        "qualify": {},
        "nomatch": ["*queue_q*", "*queue_valid_q*"],
        "script": ["memory_map", "opt_clean"],
    },
    # The started flag of an empty second entry is read only with its valid
    "039": {
        "top": "lsh_sched_fp_wdrr",
        "list": "rtl/sched/sched.f",
        "boxes": [],
        "qualify": {},
        "nomatch": ["*held_started_q*", "*held_valid_q*", "*started_now*"],
        "script": [],
    },
    "021": {
        "top": "lsh_assembler",
        "list": "rtl/assembler/assembler.f",
        "boxes": [],
        "qualify": {"assembler_regs_event_valid": "assembler_regs_event"},
        "nomatch": ["*assembler_regs_event*"],
        "script": [],
    },
    # 96-bit rows (Z = 32), because the proof at 768 bits did not finish
    "022": {
        "top": "lsh_cwbuf",
        "list": "rtl/cwbuf/cwbuf.f",
        "boxes": RAM_WRAPPERS,
        "pack": True,
        "package": {"Z": 32},
        "qualify": {},
        "nomatch": [
            "*port_bank_s2*",
            "*port_slot_s2*",
            "*port_valid_s2*",
            "*port_data_s2*",
            "*port_parity_error_s2*",
            "*first_hard_s2*",
        ],
        "script": ["memory_map", "opt_clean"],
    },
    "028": {
        "top": "lsh_retry",
        "list": ["rtl/sched/sched.f", "rtl/retry/retry.f"],
        "boxes": RAM_WRAPPERS + RETRY_SUBMODULES,
        "pack": True,
        "qualify": {"retry_output_end_valid": "retry_output_end"},
        "nomatch": ["*retry_output_end_valid*", "*retry_output_end"],
        "script": ["memory_map", "opt_clean"],
    },
    "029": {
        "top": "lsh_retry",
        "list": ["rtl/sched/sched.f", "rtl/retry/retry.f"],
        "boxes": RAM_WRAPPERS + RETRY_SUBMODULES,
        "pack": True,
        "qualify": {"retry_sched_stop_valid": "retry_sched_stop_slot"},
        "nomatch": ["*retry_sched_stop*"],
        "script": ["memory_map", "opt_clean"],
    },
    # The stop decision in the environment that the decode control gives it,
    # where the run is never raised before the first start after reset
    # (asserted by lsh_dec_stop_checker). The registers of the stall rule
    # and the sum's valid stay in their output partitions, so the proof sees
    # best cleared at every start before it is used.
    "032": {
        "top": "lsh_dec_stop",
        "list": "rtl/engine/engine.f",
        "boxes": [],
        "qualify": {},
        "environment": "stop_after_start",
        "nomatch": ["*started_q*", "*reset_done_q*", "*unit_rst_n*", "*u_unit.rst_n*",
                    "*u_unit.ctrl_stop_run*", "*unit_sum_valid*", "*u_unit.stop_ctrl_sum_valid*",
                    "*sum_valid_q*", "*rule_*", "*best_*",
                    "*count_*", "*found_*", "*pending_q*"],
        "script": [],
    },
    # The walk from reset. Its state, its clear and finish steps and its
    # activity stay in the partition of FP_UNUSABLE, so the proof sees every
    # walk pass its clear state before bad_q is read.
    "036": {
        "top": "lsh_bf_walk",
        "list": "rtl/bf/bf.f",
        "boxes": [],
        "qualify": {},
        "environment": "walk_from_reset",
        "nomatch": ["*reset_done_q*", "*unit_rst_n*", "*u_unit.rst_n*", "*state_q*",
                    "*state_d*", "*u_state_check*", "*active_q*", "*read_valid_q*",
                    "*u_pairs.ren*", "*u_unit.clear", "*walk_finish*", "*bad_q*",
                    "*unusable_q*", "*bf_regs_fp_unusable*"],
        "script": [],
    },
}

# Wrappers that give a unit the input rules of its one user
ENVIRONMENTS = {
    "walk_from_reset": """module lsh_bf_walk_env
  import lsh_pkg::*;
  import lsh_bf_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     regs_all_tbl_wr_valid,
    input  lsh_tbl_wr_t              regs_all_tbl_wr,
    input  logic                     regs_all_enable,
    output logic                     bf_regs_fp_unusable,
    output logic                     walk_ctrl_ready,
    output logic                     walk_ctrl_start,
    output logic                     walk_ctrl_illegal,
    input  logic         [COL_W-1:0] decode_walk_column,
    output lsh_bf_view_t             walk_decode_view
);
  // The proof starts both copies from reset, as the block does.
  logic reset_done_q = 1'b0;
  logic unit_rst_n;
  always_ff @(posedge clk) reset_done_q <= 1'b1;
  assign unit_rst_n = rst_n && reset_done_q;
  lsh_bf_walk u_unit (
      .clk                  (clk),
      .rst_n                (unit_rst_n),
      .regs_all_tbl_wr_valid(regs_all_tbl_wr_valid),
      .regs_all_tbl_wr      (regs_all_tbl_wr),
      .regs_all_enable      (regs_all_enable),
      .bf_regs_fp_unusable  (bf_regs_fp_unusable),
      .walk_ctrl_ready      (walk_ctrl_ready),
      .walk_ctrl_start      (walk_ctrl_start),
      .walk_ctrl_illegal    (walk_ctrl_illegal),
      .decode_walk_column   (decode_walk_column),
      .walk_decode_view     (walk_decode_view)
  );
endmodule
""",
    "stop_after_start": """module lsh_dec_stop_env
  import lsh_pkg::*;
  import lsh_dec_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      ctrl_stop_start,
    input  logic [        ITER_W-1:0] ctrl_stop_cap,
    input  logic [STALL_WINDOW_W-1:0] ctrl_stop_window,
    input  logic [STALL_MARGIN_W-1:0] ctrl_stop_margin,
    input  logic                      ctrl_stop_run,
    input  logic                      dp_stop_unsat_valid,
    input  lsh_dec_unsat_t            dp_stop_unsat,
    input  logic                      dp_stop_done_valid,
    input  lsh_dec_done_t             dp_stop_done,
    output logic [        ITER_W-1:0] stop_ctrl_cap,
    output logic                      stop_ctrl_sum_valid,
    output logic [       UNSAT_W-1:0] stop_ctrl_sum,
    output logic [        ITER_W-1:0] stop_ctrl_sum_iter,
    output logic                      stop_ctrl_converged,
    output logic                      stop_ctrl_cap_end,
    output logic                      stop_ctrl_stall
);
  // The proof starts both copies from reset, as the block does.
  logic reset_done_q = 1'b0;
  logic unit_rst_n;
  logic started_q;
  logic unit_sum_valid;
  always_ff @(posedge clk) reset_done_q <= 1'b1;
  assign unit_rst_n = rst_n && reset_done_q;
  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) started_q <= 1'b0;
    else if (ctrl_stop_start) started_q <= 1'b1;
  end
  lsh_dec_stop u_unit (
      .clk                (clk),
      .rst_n              (unit_rst_n),
      .ctrl_stop_start    (ctrl_stop_start),
      .ctrl_stop_cap      (ctrl_stop_cap),
      .ctrl_stop_window   (ctrl_stop_window),
      .ctrl_stop_margin   (ctrl_stop_margin),
      .ctrl_stop_run      (ctrl_stop_run && started_q),
      .dp_stop_unsat_valid(dp_stop_unsat_valid),
      .dp_stop_unsat      (dp_stop_unsat),
      .dp_stop_done_valid (dp_stop_done_valid),
      .dp_stop_done       (dp_stop_done),
      .stop_ctrl_cap      (stop_ctrl_cap),
      .stop_ctrl_sum_valid(unit_sum_valid),
      .stop_ctrl_sum      (stop_ctrl_sum),
      .stop_ctrl_sum_iter (stop_ctrl_sum_iter),
      .stop_ctrl_converged(stop_ctrl_converged),
      .stop_ctrl_cap_end  (stop_ctrl_cap_end),
      .stop_ctrl_stall    (stop_ctrl_stall)
  );
  // A sum is only reported after a start, and the gate keeps the valid flop
  // out of the output's own partition
  assign stop_ctrl_sum_valid = unit_sum_valid && started_q;
endmodule
""",
}

MACRO_LIST = "rtl/macros/macros_sim.f"
PACKAGE = "rtl/common/lsh_pkg.sv"

# =============================================================================
# Configuration
# =============================================================================


def read_list(path):
    with open(path, encoding="utf-8") as handle:
        return [line.split("//")[0].strip() for line in handle
                if line.split("//")[0].strip().startswith("rtl/")]


def unit_files(setup):
    """The common cells and the unit, without the files read as boxes."""
    lists = setup["list"] if isinstance(setup["list"], list) else [setup["list"]]
    files = read_list(COMMON_LIST)
    for path in lists:
        files += [name for name in read_list(path) if name not in files]
    return [name for name in files if name not in setup["boxes"]]


def write_box(source, folder):
    """A black box with the module header of source."""
    with open(source, encoding="utf-8") as handle:
        text = handle.read()
    match = re.search(r"^module\b.*?^\);", text, re.MULTILINE | re.DOTALL)
    if not match:
        sys.exit(f"no module header in {source}")
    path = os.path.join(folder, os.path.basename(source))
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("(* blackbox *)\n" + match.group(0) + "\nendmodule\n")
    return path


PORT_RE = re.compile(r"^\s*(input|output)\s+(.+?)\s+(\w+)\s*(\[[^\]]*\])?\s*,?\s*$")


def packed_kind(kind, unpacked):
    """The type of a port with its unpacked dimension moved into the packed ones."""
    size = unpacked[1:-1].strip()
    dimension = f"[{size}]" if ":" in size else f"[{size}-1:0]"
    words = kind.split(None, 1)
    if words[0] == "logic":
        return f"logic {dimension}" + (f"{words[1]}" if len(words) > 1 else "")
    return f"{kind} {dimension}"


def write_view(setup, folder):
    """A wrapper of the unit with packed ports and qualified payloads.

    Unpacked array ports are packed, because the equivalence tool matches
    each port bit once. A qualified payload reads as zero without its valid,
    and the valid leaves folded with the payload parity, so no output bit is
    the valid flop itself and the proof keeps that flop inside the payload
    partition.
    """
    source = [f for f in unit_files(setup) if f.endswith(f"/{setup['top']}.sv")][0]
    with open(source, encoding="utf-8") as handle:
        text = handle.read()
    header = re.search(r"^module\b.*?^\);", text, re.MULTILINE | re.DOTALL).group(0)
    imports = re.findall(r"^\s*import\s+[\w:*]+;", header, re.MULTILINE)
    ports = []
    for line in header.splitlines():
        match = PORT_RE.match(line)
        if match:
            ports.append(match.groups())

    qualified = setup["qualify"]
    payloads = set(qualified.values())
    kinds = {name: kind for _, kind, name, _ in ports}
    name = f"{setup['top']}_view"
    declarations = []
    body = []
    connections = []
    for direction, kind, port, unpacked in ports:
        if port in qualified or port in payloads:
            body.append(f"  {kind} {port};")
            connections.append(f"      .{port}({port})")
            continue
        if unpacked:
            declarations.append(f"    {direction} {packed_kind(kind, unpacked)} {port}")
            body.append(f"  {kind} {port}_element{unpacked};")
            source_side, target_side = (f"{port}", f"{port}_element")
            if direction == "output":
                source_side, target_side = target_side, source_side
            body.append(f"  for (genvar index = 0; index < $size({port}_element); index++) begin : "
                        f"g_{port}")
            body.append(f"    assign {target_side}[index] = {source_side}[index];")
            body.append("  end")
            connections.append(f"      .{port}({port}_element)")
            continue
        declarations.append(f"    {direction} {kind} {port}")
        connections.append(f"      .{port}({port})")
    for payload in payloads:
        declarations.append(f"    output logic [$bits({kinds[payload]}):0] {payload}_view")
    lines = [f"module {name}"] + imports + ["(", ",\n".join(declarations), ");"] + body
    joined = ",\n".join(connections)
    lines.append(f"  {setup['top']} u_unit (\n{joined}\n  );")
    for valid, payload in qualified.items():
        # a plain vector takes the fill, a named type its cast
        zero = "'0" if kinds[payload].startswith("logic") else f"{kinds[payload]}'('0)"
        lines.append(f"  {kinds[payload]} {payload}_masked;")
        lines.append(f"  assign {payload}_masked = {valid} ? {payload} : {zero};")
        lines.append(f"  assign {payload}_view = {{{valid} ^ (^{payload}_masked), "
                     f"{payload}_masked}};")
    lines.append("endmodule")
    path = os.path.join(folder, f"{name}.sv")
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    return name, path


def write_package(setup, root, folder):
    """lsh_pkg of root with the parameters of the set-up's package entry."""
    source = os.path.join(root, PACKAGE)
    with open(source, encoding="utf-8") as handle:
        text = handle.read()
    for name, value in setup["package"].items():
        text, count = re.subn(rf"(localparam\s+int\s+{name}\s*=\s*)[^;]+;", rf"\g<1>{value};",
                              text)
        if count != 1:
            sys.exit(f"package parameter {name} found {count} times in {source}")
    os.makedirs(folder, exist_ok=True)
    path = os.path.join(folder, os.path.basename(PACKAGE))
    with open(path, "w", encoding="utf-8") as handle:
        handle.write(text)
    return path


def read_commands(setup, root, box_paths, view, package=None):
    files = [os.path.join(root, name) for name in unit_files(setup)]
    if package:
        files = [package if name == os.path.join(root, PACKAGE) else name for name in files]
    top = setup["top"]
    if view:
        top = view[0]
        files.append(view[1])
    # packages first, then the boxes, then the RTL
    packages = [f for f in files if f.endswith("_pkg.sv")]
    others = [f for f in files if not f.endswith("_pkg.sv")]
    ordered = packages + box_paths + others
    lines = [f"read_slang --top {top} " + " ".join(ordered), f"prep -top {top}"]
    return lines + setup["script"]


def write_config(identifier, setup, work, gold_root, gate_root):
    boxes_dir = os.path.join(work, "boxes")
    os.makedirs(boxes_dir, exist_ok=True)
    macros = read_list(MACRO_LIST)
    box_paths = [write_box(path, boxes_dir) for path in macros + setup["boxes"]]
    view = write_view(setup, work) if setup["qualify"] or setup.get("pack") else None
    if "environment" in setup:
        text = ENVIRONMENTS[setup["environment"]]
        name = re.match(r"module\s+(\w+)", text).group(1)
        path = os.path.join(work, f"{name}.sv")
        with open(path, "w", encoding="utf-8") as handle:
            handle.write(text)
        view = (name, path)

    packages = {"gold": None, "gate": None}
    if "package" in setup:
        packages = {side: write_package(setup, root, os.path.join(work, f"{side}_package"))
                    for side, root in (("gold", gold_root), ("gate", gate_root))}
    lines = ["[gold]"] + read_commands(setup, gold_root, box_paths, view, packages["gold"])
    lines += ["", "[gate]"] + read_commands(setup, gate_root, box_paths, view, packages["gate"])
    lines += ["", "[match *]"]
    for pattern in setup["nomatch"]:
        lines += [f"gold-nomatch {pattern}", f"gate-nomatch {pattern}"]
    lines += ["", "[strategy sat]", "use sat", "depth 4",
              "", "[strategy sby]", "use sby", "depth 4", "engine abc pdr", ""]
    path = os.path.join(work, f"{identifier}.eqy")
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return path


# =============================================================================
# Main
# =============================================================================


def prove(identifier, row, work_dir, jobs):
    """Run one proof and print its verdict."""
    work = os.path.abspath(os.path.join(work_dir, identifier))
    gate_root = os.path.join(work, "mutant")
    if not run.apply_mutant(row, gate_root):
        print(f"{identifier} line gone", flush=True)
        return False
    config = write_config(identifier, SETUPS[identifier], work, os.path.abspath("."), gate_root)
    command = ["eqy", "-f", "-j", str(jobs), "-d", os.path.join(work, "eqy"), config]
    log_path = os.path.join(work, "eqy.log")
    with open(log_path, "w", encoding="utf-8") as log:
        result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, check=False)
    proved = result.returncode == 0 and "DONE (PASS" in run.read_text(log_path)
    verdict = "equivalent" if proved else "not proved"
    print(f"{identifier} {row['unit']:12} {verdict}", flush=True)
    return proved


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--csv", default="dv/mutants/mutants.csv")
    parser.add_argument("--ids", nargs="*", help="mutant ids, every set-up one when left out")
    parser.add_argument("--work-dir", default="build/equiv")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    args = parser.parse_args()

    rows = {row["id"]: row for row in run.read_table(args.csv)}
    identifiers = args.ids or sorted(SETUPS)
    for identifier in identifiers:
        if identifier not in SETUPS or identifier not in rows:
            sys.exit(f"no proof set-up for mutant {identifier}")

    # The proofs run side by side, each eqy with its share of the jobs
    share = max(1, args.jobs // len(identifiers))
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(identifiers)) as pool:
        futures = [pool.submit(prove, identifier, rows[identifier], args.work_dir, share)
                   for identifier in identifiers]
        failed = sum(not future.result() for future in futures)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
