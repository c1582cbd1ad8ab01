#!/usr/bin/env python3
import argparse
import hashlib
import os
import re
import subprocess
import sys

SEED = 7301
TARGET = 30
MIN_CONTROL = 15
MIN_PER_UNIT = 3
MAX_PER_UNIT = 4
UNITS = ["ingress", "forward", "bufmgr", "egress", "clock", "compress", "protocol", "regs"]
UNIT_BENCHES = ["bufmgr", "compress", "protocol"]
TABLE = "dv/mutants/mutants.tsv"
RANDOM_SOURCE = "build/mutants/random_source"
DROPPED_STATUS = ("line gone", "build error")

HEADER = ("# Deliberate test bugs. Each row is applied to a copy of rtl/ under build/mutants "
          "by dv/mutants/run.py and never to the product.")
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "status"]

# TEST CHOICE
# First pattern that matches "file:line text" names the test. Unit-level
# tests for units with their own testbench, top-level tests otherwise.
TEST_RULES = {
    "compress": [
        (r"fl_cmp_sorter", "random_1"),
        (r"fl_cmp_fta", "kcount"),
        (r"cycle_inc|next_cycle|cluster_len", "wrap"),
        (r"synced|cycle_ok", "syncfilter"),
        (r"single_bit|membership|memb|bit_index|got_r", "duplicates"),
        (r"span|tco", "tco_min"),
        (r"cnt_r|count", "kcount"),
        (r"edge|probe|win_r|close|ge_r", "edge"),
        (r"open|ahead|AHEAD|lowest|drain", "adjacent"),
        (r"", "random_2"),
    ],
    "bufmgr": [
        (r"reserve|rsv", "reserve"),
        (r"fl_buf_quota|quota|limit", "quota"),
        (r"fl_buf_release|refcnt|mcast|fanout", "multicast"),
        (r"fl_buf_banks", "full_rate"),
        (r"init|sweep", "reset_mid_traffic"),
        (r"fl_buf_free", "basic"),
        (r"", "random_1"),
    ],
    "protocol": [
        (r"fl_prot_permq|fl_prot_order", "permq_order"),
        (r"\bcm\b.*cold", "cm_coldstart"),
        (r"clique", "clique"),
        (r"loss", "sync_loss"),
        (r"cs_|cold|listen", "sm_coldstart"),
        (r"fl_prot_dispatch|fl_prot_sum3|cmp_req|\bhi\b|high_integrity", "cm_hi_dispatch"),
        (r"ca_|\bcm\b|fl_prot_sched", "cm_integrate"),
        (r"engine_en|active|role", "disabled"),
        (r"", "sm_integrate"),
    ],
    "ingress": [
        (r"fl_ing_parse|fl_ing_tail|crc|err|runt|drop", "errors"),
        (r"", "rc_be_unicast"),
    ],
    "forward": [
        (r"fl_fwd_police|bucket|credit|police", "policer"),
        (r"pcf", "pcf_forward"),
        (r"fl_fwd_check|err|drop", "errors"),
        (r"mcast|mask", "multicast"),
        (r"", "rc_be_unicast"),
    ],
    "egress": [
        (r"fl_egr_pcf|pcf", "pcf_forward"),
        (r"fl_egr_tt|fl_egr_guard|tt_|guard|bank|swap", "tt_basic"),
        (r"fl_egr_sched|fl_egr_queues", "throughput_mix"),
        (r"", "rc_be_unicast"),
    ],
    "clock": [
        (r"rate|trim|step|corr", "pcf_forward"),
        (r"", "tt_basic"),
    ],
    "regs": [
        (r"fl_regs_link_drops|fl_regs_port_drops|drop", "errors"),
        (r"pready|psel|penable|apb", "apb_first_cycle"),
        (r"", "regs_reset"),
    ],
}

# A changed reset value is checked by the test that resets under traffic.
RESET_TESTS = {
    "compress": "reset_mid",
    "bufmgr": "reset_mid_traffic",
    "protocol": "reset_mid",
    "regs": "regs_reset",
    "ingress": "reset_mid_traffic",
    "forward": "reset_mid_traffic",
    "egress": "reset_mid_traffic",
    "clock": "reset_mid_traffic",
}

# SOURCE SCANNING
TOKEN = re.compile(r"""
    (?P<num>\d*'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ?]+|'[01xXzZ]\b|\d[\d_]*)
  | (?P<id>[A-Za-z_$][\w$]*)
  | (?P<op><<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|->|::|\+:|-:|\+\+|--|~&|~\||~\^|\^~|[<>!~&|^+\-*/%?:=.,;#@'(){}\[\]])
  | (?P<str>"[^"]*")
  | (?P<ws>\s+)
""", re.X)

DECL = re.compile(r"^\s*((input|output|inout|logic|wire|reg|bit|byte|int|integer|longint|genvar|"
                  r"parameter|localparam|typedef|struct|enum|union|import|export|function|"
                  r"endfunction|task|endtask|module|endmodule|package|endpackage|interface|"
                  r"endinterface|generate|endgenerate|always_ff|always_comb|always_latch|always|"
                  r"initial|final|for|foreach|begin|end|endcase)\b|default\s*:\s*(begin)?\s*$|[`$}])")
USER_DECL = re.compile(r"^\s*[\w:]+\s+(signed\s+|unsigned\s+)?(\[[^\]]*\]\s*)*\w+(\s*\[[^\]]*\])*"
                       r"\s*(,\s*\w+(\s*\[[^\]]*\])*\s*)*;")
# Reset conditions, parameter overrides, labels and system tasks
SKIP = re.compile(r"^\s*(if\s*\(\s*!?\s*i_rst_n\s*\)|\.[A-Z][A-Z0-9_]*\s*\(|[a-z]\w*\s*:\s*$)|"
                  r"begin\s*:\s*g_|\$(error|display|fatal|warning|info)")
CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?(if|unique\s+case|priority\s+case|case|casez|while)\b")
CONTROL_NAME = re.compile(r"(state|valid|ready|_en\b|_en_|enable|grant|req|push|pop|done|busy|"
                          r"full|empty|accept|fire|stall|ack|start|stop|hit|_ok|match|sel|last|"
                          r"first|open|live|pend|arm|load|clear|drop|flush|active|synced|hold|"
                          r"err|\bok\b|\bgo\b|_go\b|kill|stop|idle|wait|\bwe\b|_we\b)", re.I)


def tokens(text):
    out = []
    pos = 0
    while pos < len(text):
        match = TOKEN.match(text, pos)
        if not match:
            out.append(("other", text[pos], pos, pos + 1))
            pos += 1
            continue
        if match.lastgroup != "ws":
            out.append((match.lastgroup, match.group(), match.start(), match.end()))
        pos = match.end()
    return out


def strip_comment(line, in_block):
    code = ""
    pos = 0
    while pos < len(line):
        if in_block:
            end = line.find("*/", pos)
            if end < 0:
                return code, True
            pos = end + 2
            in_block = False
            continue
        start_line = line.find("//", pos)
        start_block = line.find("/*", pos)
        starts = [s for s in (start_line, start_block) if s >= 0]
        if not starts:
            code += line[pos:]
            break
        first = min(starts)
        code += line[pos:first]
        if first == start_line:
            break
        pos = first + 2
        in_block = True
    return code, in_block


def single_bit_names(lines):
    names = set()
    state = set()
    for line in lines:
        match = re.match(r"^\s*(input|output)?\s*(logic|bit|wire|reg)\s+(\w+(\s*,\s*\w+)*)\s*[;,]", line)
        if match:
            names.update(n.strip() for n in match.group(3).split(","))
        match = re.match(r"^\s*(input|output)?\s*(\w+_e)\s+(\w+)", line)
        if match:
            state.add(match.group(3))
    return names, state


def scan_file(path):
    with open(path) as handle:
        raw = handle.read().split("\n")
    one_bit, states = single_bit_names(raw)
    text_all = "\n".join(raw)
    rows = []
    in_block = False
    synth_depth = 0
    header = False
    head_kind = None
    depth = 0
    continuing = False
    reset_depth = 0
    for number, line in enumerate(raw, 1):
        code, in_block = strip_comment(line, in_block)
        stripped = code.strip()

        # ASSERTION REGIONS
        if synth_depth:
            if re.match(r"`(ifdef|ifndef)\b", stripped):
                synth_depth += 1
            elif stripped.startswith("`endif"):
                synth_depth -= 1
            continue
        if re.match(r"`ifndef\s+SYNTHESIS\b", stripped):
            synth_depth = 1
            continue

        # MODULE HEADER
        if re.match(r"^(module|interface|package)\b", stripped):
            header = not stripped.startswith("package")
            depth = 0
            continue
        if header:
            if re.search(r"\)\s*;", stripped):
                header = False
            continue
        if not stripped:
            continue

        toks = tokens(code)
        in_reset = reset_depth > 0
        if reset_depth:
            for kind, value, _, _ in toks:
                reset_depth += (value == "begin") - (value == "end")
                if not reset_depth:
                    break
            in_reset = reset_depth > 0
        elif re.match(r"^\s*if\s*\(\s*!\s*i_rst_n\s*\)\s*begin", code):
            reset_depth = 1
        head_line = not continuing
        if head_line:
            head_kind = classify_head(stripped, toks, one_bit, states)
        for kind, value, _, _ in toks:
            if value in "([{":
                depth += 1
            elif value in ")]}":
                depth = max(0, depth - 1)
        last = toks[-1][1] if toks else ""
        continuing = depth > 0 or last in ("&&", "||", "|", "&", "+", "-", "?", ":", "=", "<=",
                                           "==", "!=", "^", "*", "(", ",") and not re.match(
                                               r"^\s*(case|unique|priority)", stripped)
        if last == ":" and re.match(r"^[\w'\s,]+:$", stripped):
            continuing = False

        if not head_line and head_kind is None:
            continue
        if head_line and (DECL.match(stripped) or USER_DECL.match(stripped)):
            if not CONDITION.match(stripped) and not stripped.startswith("end else"):
                head_kind = None
                continue
        if SKIP.search(stripped) or re.match(r"^\s*for\s*\(", stripped):
            continue
        region = expression_region(code, toks, head_line)
        if region is None:
            continue
        fault = pick_fault(code, toks, region, text_all, CONDITION.match(stripped) is not None)
        if fault is None:
            continue
        if line.startswith(code):
            fault += line[len(code):]
        # A data register's reset value is mostly overwritten before it is
        # read, so only control registers are drawn inside a reset branch.
        if in_reset and head_kind != "control":
            continue
        rows.append((number, line, fault, head_kind or "data", in_reset))
    return rows


def classify_head(stripped, toks, one_bit, states):
    if CONDITION.match(stripped) or stripped.startswith("end else"):
        return "control"
    target = None
    if toks and toks[0][1] == "." and len(toks) > 1:
        target = toks[1][1]
    for index, (kind, value, _, _) in enumerate(toks):
        if value in ("=", "<=") and index > 0:
            lhs = [t for t in toks[:index] if t[1] != "assign"]
            if lhs and lhs[0][0] == "id":
                target = lhs[0][1]
                while len(lhs) > 2 and lhs[1][1] == "." and lhs[2][0] == "id":
                    target += "." + lhs[2][1]
                    lhs = lhs[2:]
            break
    if target is None:
        return "data"
    base = re.sub(r"_(r|nxt|q|d)$", "", target)
    if target in one_bit or target in states or CONTROL_NAME.search(base):
        return "control"
    return "data"


def expression_region(code, toks, head_line):
    # The left side of an assignment is left alone. A condition keeps its
    # parentheses, a continuation line is all expression.
    if not toks:
        return None
    if not head_line:
        return (0, len(code))
    first = toks[0][1]
    if first in ("if", "case", "casez", "while", "return", "else", "end", "unique", "priority"):
        return (0, len(code))
    if first == ".":
        open_at = code.find("(")
        return (open_at, len(code)) if open_at >= 0 else None
    level = 0
    for kind, value, start, end in toks:
        if value in "([{":
            level += 1
        elif value in ")]}":
            level -= 1
        elif level == 0 and value in ("=", "<="):
            return (end, len(code))
    return None


def is_operand(token):
    return token is not None and (token[0] in ("num", "id") or token[1] in (")", "]", "}"))


def in_brackets(toks, index):
    level = 0
    for kind, value, _, _ in toks[:index]:
        if value == "[":
            level += 1
        elif value == "]":
            level -= 1
    return level > 0


def pick_fault(code, toks, region, text_all, condition):
    lo, hi = region
    inside = [(i, t) for i, t in enumerate(toks) if lo <= t[2] and t[3] <= hi]
    if not inside:
        return None

    def prev(i):
        return toks[i - 1] if i > 0 else None

    def nxt(i):
        return toks[i + 1] if i + 1 < len(toks) else None

    def swap(token, new):
        return code[:token[2]] + new + code[token[3]:]

    # OPERATOR LIST
    binary_swaps = [("==", "!="), ("!=", "=="), ("<", "<="), ("<=", "<"), (">", ">="),
                    (">=", ">"), ("&&", "||"), ("||", "&&"), ("|", "&"), ("&", "|")]
    for old, new in binary_swaps:
        for i, token in inside:
            if token[1] == old and is_operand(prev(i)):
                return swap(token, new)

    # A part-select bound is left alone, since changing it changes the width.
    one = re.compile(r"^(1|\d*'[dbh]0*1)$")
    for sign, new in (("+", "-"), ("-", "+")):
        for i, token in inside:
            follow = nxt(i)
            if (token[1] == sign and is_operand(prev(i)) and follow and one.match(follow[1])
                    and not in_brackets(toks, i)):
                return swap(token, new)

    for i, token in inside:
        if token[1] in ("!", "~") and not is_operand(prev(i)):
            return swap(token, "")
    if condition:
        match = re.match(r"^(\s*(end\s+)?(else\s+)?if\s*)\((.*)\)(\s*begin)?\s*$", code)
        if match:
            return match.group(1) + "(!(" + match.group(4) + "))" + (match.group(5) or "")

    flips = {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"}
    for i, token in inside:
        if token[1] in flips:
            return swap(token, flips[token[1]])

    if condition:
        for i, token in inside:
            if token[0] == "id" and token[1].endswith("_r"):
                partner = token[1][:-2] + "_nxt"
                if re.search(r"\b%s\b" % partner, text_all):
                    return swap(token, partner)

    for i, token in inside:
        follow = nxt(i)
        after = toks[i + 2] if i + 2 < len(toks) else None
        if (token[1] == "[" and is_operand(prev(i)) and follow and follow[0] == "num"
                and re.match(r"^\d+$", follow[1]) and after and after[1] == "]"):
            value = int(follow[1])
            return swap(follow, str(value - 1 if value > 0 else value + 1))
    return None


def candidates(root):
    found = []
    for unit in UNITS:
        folder = os.path.join(root, "rtl", unit)
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".sv"):
                continue
            path = os.path.join("rtl", unit, name)
            for number, old, new, kind, in_reset in scan_file(os.path.join(root, path)):
                found.append((unit, path, number, kind, old, new, in_reset))
    return found


def test_for(unit, path, text, in_reset):
    if in_reset:
        return RESET_TESTS[unit]
    subject = os.path.basename(path) + ":" + text
    for pattern, test in TEST_RULES[unit]:
        if re.search(pattern, subject, re.I):
            return test
    return TEST_RULES[unit][-1][1]


def test_column(unit, test):
    suite = unit if unit in UNIT_BENCHES else "top"
    return suite + "/" + test


# DRAW
def random_source(root):
    path = os.path.join(root, RANDOM_SOURCE)
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "wb") as handle:
        for block in range(1 << 14):
            handle.write(hashlib.sha256(b"%d:%d" % (SEED, block)).digest())
    return path


def shuffled(root, found):
    listing = "".join("%d\n" % i for i in range(len(found)))
    order = subprocess.run(["shuf", "--random-source=" + random_source(root)], input=listing,
                           stdout=subprocess.PIPE, text=True, check=True).stdout.split()
    return [found[int(i)] for i in order]


def read_table(path):
    rows = []
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.startswith("#") or line.startswith("id\t") or not line.strip():
                    continue
                rows.append(dict(zip(COLUMNS, line.rstrip("\n").split("\t"))))
    return rows


def write_table(path, rows):
    with open(path, "w") as handle:
        handle.write(HEADER + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[c]) for c in COLUMNS) + "\n")


def draw(root, kept):
    per_unit = {u: 0 for u in UNITS}
    control = data = 0
    taken = set()
    for row in kept:
        per_unit[row["unit"]] += 1
        control += row["kind"] == "control"
        data += row["kind"] == "data"
        taken.add((row["file"], row["old"]))
    next_id = 1 + max([int(r["id"][1:]) for r in kept] or [0])

    added = []
    for unit, path, number, kind, old, new, in_reset in shuffled(root, candidates(root)):
        if len(kept) + len(added) >= TARGET:
            break
        if (path, old.strip()) in taken or per_unit[unit] >= MAX_PER_UNIT:
            continue
        if kind == "data" and data >= TARGET - MIN_CONTROL:
            continue
        after = len(kept) + len(added) + 1
        owed = sum(max(0, MIN_PER_UNIT - per_unit[u]) for u in UNITS if u != unit)
        if TARGET - after < owed:
            continue
        test = test_column(unit, test_for(unit, path, old, in_reset))
        added.append({"id": "M%02d" % next_id, "unit": unit, "file": path, "line": number,
                      "kind": kind, "old": old.strip(), "new": new.strip(), "test": test,
                      "status": "pending"})
        next_id += 1
        per_unit[unit] += 1
        taken.add((path, old.strip()))
        if kind == "control":
            control += 1
        else:
            data += 1
    return added, per_unit, control


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--list", action="store_true", help="print every candidate line")
    opts = parser.parse_args()
    table = os.path.join(opts.root, TABLE)

    if opts.list:
        for unit, path, number, kind, old, new, in_reset in candidates(opts.root):
            print("%s\t%s:%d\t%s%s\t%s\t=> %s" % (unit, path, number, kind, " reset" * in_reset,
                                                 old.strip(), new.strip()))
        return 0

    # Rows already drawn stay, except those that no longer build or whose line is gone.
    kept = [r for r in read_table(table) if r["status"] not in DROPPED_STATUS]
    added, per_unit, control = draw(opts.root, kept)
    rows = kept + added
    write_table(table, rows)
    print("%d rows (%d new), %d control, per unit: %s" % (
        len(rows), len(added), control, " ".join("%s=%d" % kv for kv in per_unit.items())))
    if len(rows) < TARGET or control < MIN_CONTROL or min(per_unit.values()) < MIN_PER_UNIT:
        print("draw incomplete: not enough candidate lines")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
