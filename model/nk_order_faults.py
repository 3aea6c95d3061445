#!/usr/bin/env python3
"""Deliberate faults for the ordering model, each applied to a copy of nk_order.m.

Every fault must make the checker report the listed error. Run from the repository root:
    python3 model/nk_order_faults.py BUILD_DIR [FAULT ...]
"""
import pathlib
import re
import subprocess
import sys

MODEL = pathlib.Path(__file__).with_name("nk_order.m")

EXPIRY_TO_PIPE = """  pipe_push(item);
  undefine tag;
  tag.state := T_QUAR;"""

EOP_COMMIT = """    assert tag.state = T_LIVE & tag.busy "tag left while its completion was open";
    tag.busy := false;
    if good then"""

# name: (edits, expected error); one thread, so the first error found is always the same
FAULTS = {
    "tmo_bypass": (
        [(EXPIRY_TO_PIPE, """  tmo_q[tmo_n].owner := item.owner;
  tmo_q[tmo_n].remain := item.size;
  tmo_q[tmo_n].pw_before := item.pw_before;
  tmo_n := tmo_n + 1;
  undefine tag;
  tag.state := T_QUAR;""")],
        "timeout completion passed an older posted write"),
    "tmo_bypass_same_request": (
        [(EXPIRY_TO_PIPE, """  tmo_q[tmo_n].owner := item.owner;
  tmo_q[tmo_n].remain := item.size;
  tmo_q[tmo_n].pw_before := 0;
  tmo_n := tmo_n + 1;
  undefine tag;
  tag.state := T_QUAR;""")],
        "answer ends without the whole byte count"),
    "expire_busy": (
        [("  tag.state = T_LIVE & !tag.busy & tag.age = TMO_LIMIT & pipe_n < PIPE_CAP",
          "  tag.state = T_LIVE & tag.age = TMO_LIMIT & pipe_n < PIPE_CAP"),
         (EOP_COMMIT, """    if tag.state = T_LIVE then
    tag.busy := false;
    if good then"""),
         ("""        tag.state := T_FREE;
      end;
    end;
    rx_open := false;""", """        tag.state := T_FREE;
      end;
    end;
    end;
    rx_open := false;""")],
        "more data than requested"),
    "no_quarantine": (
        [("""  undefine tag;
  tag.state := T_QUAR;
  tag.quar_age := 0;""", """  undefine tag;
  tag.state := T_FREE;""")],
        "completion taken as the answer to another request"),
    "release_at_header": (
        [("""        tag.busy := true;
        rx_open := true;""", """        tag.remain := tag.remain - size;
        if tag.remain = 0 then
          undefine tag;
          tag.state := T_FREE;
        else
          tag.busy := true;
        end;
        rx_open := true;"""),
         (EOP_COMMIT, """    if tag.state = T_LIVE then tag.busy := false; end;
    if false then""")],
        "answer ends without the whole byte count"),
    "log_no_wait": (
        [("  log_state = LW_WAIT & !epoch0_pw_in_pipe()", "  log_state = LW_WAIT")],
        "completion record before its epoch's data"),
    "irq_early": (
        [("""begin
  log_state := LW_CREC;
end;""", """begin
  log_state := LW_CREC;
  emsi_pending := true;
end;"""),
         ("""  lp_push(L_CREC);
  emsi_pending := true;""", "  lp_push(L_CREC);")],
        "epoch interrupt before the completion record"),
    "lc_no_fc_stamp": (
        [("  lc_q[lc_n].fc_wait := fc_n;", "  lc_q[lc_n].fc_wait := 0;")],
        "answer ends without the whole byte count"),
    "fc_no_fp_stamp": (
        [("    fc_q[fc_n].fp_wait := fp_w;", "    fc_q[fc_n].fp_wait := 0;")],
        "completion passed an older posted write"),
    "np_no_fp_stamp": (
        [("    np_q[np_n].fp_wait := fp_w;", "    np_q[np_n].fp_wait := 0;")],
        "read passed an older posted write"),
    "lp_no_fp_stamp": (
        [("  lp_q[lp_n].fp_wait := fp_n;", "  lp_q[lp_n].fp_wait := 0;")],
        "completion record before its epoch's data"),
    "no_credit_restore": (
        [("  if fc_q[0].state = C_GOOD then", """  if fc_q[0].state != C_GOOD then
    h_cpl_cr := h_cpl_cr - 1;
  end;
  if fc_q[0].state = C_GOOD then""")],
        "deadlock"),
    "hi_stamp_beat_start": (
        [("""    if low.kind = I_PW then
      fp_w := fp_w + 1;
    end;""", "")],
        "passed an older posted write"),
    "fc_pair_head_only": (
        [("      return fc_q[i].fp_wait = 0 & fc_q[i].lp_wait = 0 & fc_q[i].state != C_OPEN;",
          "      return (i = 1 | fc_q[i].fp_wait = 0) & fc_q[i].lp_wait = 0 & fc_q[i].state != C_OPEN;")],
        "completion passed an older posted write"),
    "credit_per_grant": (
        [("""  return h_p_cr >= p_class(lo) + p_class(hi)
    & h_cpl_cr >= cpl_class(lo) + cpl_class(hi);""",
          """  return (p_class(lo) + p_class(hi) = 0 | h_p_cr > 0)
    & (cpl_class(lo) + cpl_class(hi) = 0 | h_cpl_cr > 0);""")],
        "TX sent without credit"),
}


def run(build, name):
    edits, expected = FAULTS[name]
    text = MODEL.read_text()
    for old, new in edits:
        if text.count(old) != 1:
            return f"edit does not apply: {old.splitlines()[0]!r}"
        text = text.replace(old, new)
    src = build / f"{name}.m"
    src.write_text(text)
    subprocess.run(["rumur", "--threads", "1", str(src), "-o", str(build / f"{name}.c")],
                   check=True, capture_output=True)
    subprocess.run(["gcc", "-O2", "-mcx16", "-o", str(build / name), str(build / f"{name}.c"),
                    "-lpthread"], check=True)
    try:
        out = subprocess.run([str(build / name)], capture_output=True, text=True,
                             timeout=600).stdout
    except subprocess.TimeoutExpired:
        return "time-out"
    (build / f"{name}.log").write_text(out)
    found = re.search(r"error trace for the error:\s*\n\s*(.*)", out)
    if not found:
        return "no error reported"
    if expected in found.group(1):
        return None
    return f"other error: {found.group(1).strip()}"


def main():
    build = pathlib.Path(sys.argv[1])
    build.mkdir(parents=True, exist_ok=True)
    names = sys.argv[2:] or list(FAULTS)
    failed = 0
    for name in names:
        problem = run(build, name)
        print(f"{name:26s} {'caught' if problem is None else 'NOT CAUGHT: ' + problem}")
        failed += problem is not None
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
