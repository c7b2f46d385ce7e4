#!/usr/bin/env python3
"""Draws one-line RTL faults and writes dv/mutants/mutants.tsv.

Candidate lines are statements and conditions of the unit RTL files. They are
split into control and datapath lines, each list is shuffled once with shuf
from a random source made from a fixed seed string, and the first lines of
each list get the first applicable operator of a fixed list. An existing table
is kept: the draw must reproduce its rows, and --add only appends new rows.
"""

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
SEED = "uyuni-dce mutants, first draw"
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test"]

# Wrappers, wiring and shared types carry no unit logic.
EXCLUDED = {"udc_pkg.sv", "udc_top.sv", "udc_slice_core.sv", "udc_rst_sync.sv"}

UNIT_OF = {
    "udc_rc.sv": "rc",
    "udc_rc_pkg.sv": "rc",
    "udc_rc_set.sv": "rc",
    "udc_rate_seq.sv": "rc",
    "udc_pred.sv": "pred",
    "udc_pred_front.sv": "pred",
    "udc_pred_loop.sv": "pred",
    "udc_pred_bp.sv": "bp",
    "udc_pred_bp_pkg.sv": "bp",
    "udc_pred_bp_search.sv": "bp",
    "udc_pred_bp_decide.sv": "bp",
    "udc_ich.sv": "ich",
    "udc_ich_pkg.sv": "ich",
    "udc_ich_match.sv": "ich",
    "udc_ich_window.sv": "ich",
    "udc_ich_select.sv": "ich",
    "udc_ich_store.sv": "ich",
    "udc_lbuf_lane.sv": "lbuf",
    "udc_lbuf.sv": "lbuf",
    "udc_smux.sv": "smux",
    "udc_smux_fifo.sv": "smux",
    "udc_rbuf.sv": "rbuf",
    "udc_rbuf_sched.sv": "rbuf",
    "udc_rbuf_store.sv": "rbuf",
    "udc_ec.sv": "ec",
    "udc_ec_packer.sv": "ec",
    "udc_ife.sv": "ife",
    "udc_ife_csc.sv": "ife",
    "udc_ife_deal.sv": "ife",
    "udc_cfg.sv": "cfg",
    "udc_cfg_derive.sv": "cfg",
    "udc_cfg_regs.sv": "cfg",
    "udc_pkt.sv": "pkt",
    "udc_stat.sv": "stat",
    "udc_core_port.sv": "core",
}

# Unit tests by unit, and the top-level test most likely to reach each other file
UNIT_TEST = {"ich": "unit/ich", "bp": "unit/bp", "rc": "unit/rc", "pred": "unit/loop", "lbuf": "unit/loop", "smux": "unit/smux", "rbuf": "unit/smux"}
FILE_TEST = {
    "udc_ec.sv": "random_1",
    "udc_ec_packer.sv": "random_1",
    "udc_ife.sv": "framing_error",
    "udc_ife_deal.sv": "framing_error",
    "udc_ife_csc.sv": "random_1",
    "udc_cfg.sv": "frames_new_set",
    "udc_cfg_derive.sv": "random_1",
    "udc_cfg_regs.sv": "reg_access",
    "udc_pkt.sv": "backpressure_long",
    "udc_stat.sv": "random_1",
}

# Signal names of control state: valids, readies, enables, states, counters and pointers
CONTROL_NAME = re.compile(
    r"(valid|ready|stop|state|enable|_en\b|_en_|count|cnt|ptr|first|last|done|busy|full|empty|fire|pop|push|"
    r"take|_go\b|start|flag|req|hit|sel|idle|pending|phase|head|tail|_wr|_rd|wr_|rd_|step|slot|line|group)",
    re.IGNORECASE,
)

LOGIC_OPERATOR = re.compile(r"&&|\|\||==|!=")
DECL_START = re.compile(
    r"^\s*(module|endmodule|import|input|output|inout|logic|wire|reg|bit|int|integer|localparam|parameter|"
    r"typedef|function|endfunction|task|endtask|generate|endgenerate|genvar|always_ff|always_comb|always_latch|"
    r"initial|begin|end|endcase|else\s*$|else\s+begin|for\s*\(|package|endpackage|`|\)|\(|bind|automatic|"
    r"return|unique\s+case|case|casez|priority)\b"
)
RESET_CONDITION = re.compile(r"^\s*!\s*rst_n\s*$")
IF_LINE = re.compile(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*begin)?\s*$")
ASSIGN_LINE = re.compile(
    r"^(\s*(?:assign\s+)?(?:[\w']+(?:\s*,\s*[\w']+)*\s*:\s*)?"
    r"[A-Za-z_][\w]*(?:\s*\[[^\]]*\])*(?:\.[A-Za-z_]\w*(?:\s*\[[^\]]*\])*)*\s*)(<=|=)(?!=)(.*;)\s*$"
)


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def candidate_lines(path):
    """(line number, text, kind, prefix, region, suffix) of every mutable line."""
    out = []
    in_block = False
    reset_depth = 0  # begin/end depth inside a reset branch, whose values are not drawn
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    for number, raw in enumerate(lines, start=1):
        text = raw
        code = strip_comment(text)
        if reset_depth:
            reset_depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
            continue
        if IF_LINE.match(code) and RESET_CONDITION.match(IF_LINE.match(code).group(2)):
            reset_depth = 1 if re.search(r"\bbegin\s*$", code) else 0
            continue
        if in_block:
            if "*/" in text:
                in_block = False
            continue
        if "/*" in text:
            if "*/" not in text:
                in_block = True
            continue
        if not code.strip() or code != text.rstrip() or "\t" in text:
            continue
        match = IF_LINE.match(code)
        if match:
            region = match.group(2)
            if region.count("(") != region.count(")"):
                continue
            out.append((number, raw, "if", match.group(1) + "(", region, ")" + (match.group(3) or "")))
            continue
        if DECL_START.match(code):
            continue
        match = ASSIGN_LINE.match(code)
        if match and not code.lstrip().startswith("."):
            lhs = match.group(1)
            region = match.group(3)[:-1]
            if "{" in region and "}" not in region:
                continue
            out.append((number, raw, "assign:" + lhs.strip(), lhs + match.group(2), region, ";"))
    return out


# OPERATORS
# Each returns the new region text, or None when it does not apply. Index
# expressions in brackets are left alone so that widths keep.
def outside_brackets(region):
    depth = 0
    mask = []
    for ch in region:
        if ch == "[":
            depth += 1
        mask.append(depth == 0)
        if ch == "]":
            depth = max(0, depth - 1)
    # the width of a cast, as in (Width + 1)'(value), is left alone as well
    for match in re.finditer(r"\([^()]*\)'", region):
        for i in range(match.start(), match.end()):
            mask[i] = False
    return mask


def swap_first(region, pattern, replace):
    mask = outside_brackets(region)
    for match in re.finditer(pattern, region):
        if all(mask[match.start():match.end()]):
            return region[:match.start()] + replace(match.group(0)) + region[match.end():]
    return None


def op_eq_ne(region):
    return swap_first(region, r"(?<![=!<>])(==|!=)(?!=)", lambda s: "!=" if s == "==" else "==")


def op_lt_le(region):
    return swap_first(region, r"(?<![<=!>])(<=|<)(?![<=])", lambda s: "<" if s == "<=" else "<=")


def op_gt_ge(region):
    return swap_first(region, r"(?<![>=\-<!])(>=|>)(?![>=])", lambda s: ">" if s == ">=" else ">=")


def op_land_lor(region):
    return swap_first(region, r"(&&|\|\|)", lambda s: "||" if s == "&&" else "&&")


def op_and_or(region):
    return swap_first(region, r"(?<![&|])(&|\|)(?![&|=])", lambda s: "|" if s == "&" else "&")


def op_add_sub(region):
    return swap_first(region, r"(?<=[\w\)\]'\s])\s(\+|-)\s(?=[\w\(\{'])", lambda s: s.replace("+", "#").replace("-", "+").replace("#", "-"))


def op_not_cond(region):
    return None


def op_const_bit(region):
    return swap_first(region, r"1'b[01]", lambda s: "1'b0" if s == "1'b1" else "1'b1")


def op_drop_not(region):
    return swap_first(region, r"~(?=[\w\(\{])", lambda s: "")


def op_inc_two(region):
    return swap_first(region, r"\+\s*(\w+'\(1\)|1'b1|1)\b", lambda s: s.replace("1'b1", "2").replace("(1)", "(2)").replace("1", "2"))


OPERATORS = [
    ("eq_ne", op_eq_ne),
    ("lt_le", op_lt_le),
    ("gt_ge", op_gt_ge),
    ("land_lor", op_land_lor),
    ("and_or", op_and_or),
    ("add_sub", op_add_sub),
    ("not_cond", op_not_cond),
    ("const_bit", op_const_bit),
    ("drop_not", op_drop_not),
    ("inc_two", op_inc_two),
]


def mutate(cand):
    """New line text and the operator name, from the first operator that applies."""
    number, raw, kind, prefix, region, suffix = cand
    indent_code = strip_comment(raw)
    for name, op in OPERATORS:
        if name == "not_cond":
            if kind != "if":
                continue
            new_region = "!(" + region + ")"
        else:
            new_region = op(region)
        if new_region is None or new_region == region:
            continue
        new = prefix + new_region + suffix
        if new == indent_code:
            continue
        return new, name
    return None, None


def classify(cand):
    """Conditions, logic equations and updates of control state are control; values are datapath."""
    kind = cand[2]
    if kind == "if":
        return "control"
    lhs = kind.split(":", 1)[1]
    name = re.sub(r"^assign\s+", "", lhs)
    name = re.sub(r"^[\w']+(?:\s*,\s*[\w']+)*\s*:\s*", "", name)
    if CONTROL_NAME.search(name) or LOGIC_OPERATOR.search(cand[4]):
        return "control"
    return "datapath"


def random_source(directory):
    path = os.path.join(directory, "random_source.bin")
    with open(path, "wb") as handle:
        handle.write(hashlib.shake_256(SEED.encode()).digest(1 << 20))
    return path


def shuffled(keys, source):
    result = subprocess.run(["shuf", "--random-source=" + source], input="\n".join(keys) + "\n",
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.split("\n") if line]


def draw():
    """Both classes in shuffled order, each entry a complete row without its id."""
    rtl = os.path.join(ROOT, "rtl")
    files = sorted(f for f in os.listdir(rtl)
                   if f.startswith("udc_") and f.endswith(".sv") and f not in EXCLUDED and not f.startswith("udc_ram_"))
    pools = {"control": {}, "datapath": {}}
    for name in files:
        for cand in candidate_lines(os.path.join(rtl, name)):
            new, _ = mutate(cand)
            if new is None:
                continue
            unit = UNIT_OF[name]
            row = {
                "unit": unit,
                "file": "rtl/" + name,
                "line": str(cand[0]),
                "class": classify(cand),
                "old": cand[1],
                "new": new,
                "test": UNIT_TEST.get(unit, FILE_TEST.get(name, "random_1")),
            }
            pools[row["class"]]["%s:%d" % (name, cand[0])] = row
    with tempfile.TemporaryDirectory() as tmp:
        source = random_source(tmp)
        order = {cls: [pools[cls][key] for key in shuffled(sorted(pools[cls]), source)] for cls in pools}
    return order


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    rows = []
    for line in lines[1:]:
        if line:
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def write_table(rows):
    with open(TABLE, "w", encoding="utf-8") as handle:
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[c] for c in COLUMNS) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--count", type=int, default=30, help="rows of the first draw, half of each class")
    parser.add_argument("--add", type=int, default=0, help="rows to append to an existing table, half of each class")
    parser.add_argument("--unit", action="append", default=[], help="draw added rows from this unit only")
    parser.add_argument("--file", action="append", default=[], help="draw added rows from this RTL file only")
    parser.add_argument("--print", action="store_true", help="print the pools and the draw, write nothing")
    args = parser.parse_args()

    order = draw()
    files = {"rtl/" + os.path.basename(name) for name in args.file}
    known = {row["file"] for rows in order.values() for row in rows}
    if files - known:
        print("no candidate lines in %s" % ", ".join(sorted(files - known)), file=sys.stderr)
        return 1
    existing = read_table()
    if args.print:
        for cls, rows in order.items():
            print("%s: %d candidate lines" % (cls, len(rows)))
            for row in rows[:40]:
                print("  %s:%s  %s  ->  %s" % (row["file"], row["line"], row["old"].strip(), row["new"].strip()))
        return 0

    if existing and not args.add:
        print("mutants.tsv has %d rows and is kept; --add N appends N rows" % len(existing))
        return 0

    # a later draw goes on past the last row already drawn of each class
    rows = list(existing)
    used = {(r["file"], r["line"]) for r in rows}
    want = args.add if existing else args.count
    per_class = {"control": want // 2, "datapath": want - want // 2}
    for cls in ("control", "datapath"):
        keys = [(row["file"], row["line"]) for row in order[cls]]
        # a draw from chosen units or files goes on past the last row already drawn from them
        units = {(row["file"], row["line"]): row["unit"] for row in order[cls]}

        def chosen(key):
            return (not args.unit or units[key] in args.unit) and (not files or key[0] in files)

        mine = [k for k in used if k in keys and chosen(k)]
        start = 1 + max([keys.index(k) for k in mine] or [-1])
        taken = 0
        for row in order[cls][start:]:
            if taken == per_class[cls]:
                break
            if not chosen((row["file"], row["line"])):
                continue
            if (row["file"], row["line"]) in used:
                continue
            rows.append(dict(row))
            used.add((row["file"], row["line"]))
            taken += 1
        if taken < per_class[cls]:
            print("only %d %s lines left to draw" % (taken, cls), file=sys.stderr)
    next_id = 1 + max([int(r["id"][1:]) for r in existing] or [0])
    for row in rows[len(existing):]:
        row["id"] = "m%02d" % next_id
        next_id += 1
    write_table(rows)
    print("mutants.tsv: %d rows (%d new)" % (len(rows), len(rows) - len(existing)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
