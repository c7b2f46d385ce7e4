#!/usr/bin/env python3

import argparse
import os
import re
import shutil
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
SELECT = "udc_mutant_pkg::selected"
TYPES = {"logic", "bit", "int", "integer", "byte", "shortint", "longint", "reg", "wire", "genvar", "automatic",
         "localparam", "parameter", "var", "typedef", "for", "foreach", "while", "repeat", "return", "case"}


def split_comment(text):
    at = text.find("//")
    return (text, "") if at < 0 else (text[:at].rstrip(), " " + text[at:])


def closing_paren(text, start):
    depth = 0
    for at in range(start, len(text)):
        if text[at] == "(":
            depth += 1
        elif text[at] == ")":
            depth -= 1
            if depth == 0:
                return at
    return -1


# Position of the first = outside brackets. The target holds no operator, so
# this is the assignment (with the < before it in a nonblocking one).
def assign_at(text):
    depth = 0
    for at, char in enumerate(text):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char == "=":
            return at
    return -1


# LINE SHAPES
def rewrite(old, new, number):
    test = f"({SELECT} == {number})"
    old_code, comment = split_comment(old)
    new_code, _ = split_comment(new)
    indent = old_code[:len(old_code) - len(old_code.lstrip())]

    # if (cond) begin, end else if (cond) begin
    match = re.match(r"^(\s*(?:end\s+else\s+)?if\s*)\(", old_code)
    if match:
        head = match.group(1)
        if not new_code.startswith(head + "("):
            return None, "the new text does not keep the if"
        old_end = closing_paren(old_code, len(head))
        new_end = closing_paren(new_code, len(head))
        if old_end < 0 or new_end < 0 or old_code[old_end:] != new_code[new_end:]:
            return None, "the condition does not close on the line"
        old_cond = old_code[len(head) + 1:old_end]
        new_cond = new_code[len(head) + 1:new_end]
        # Each side is reduced to one bit so that it keeps its own width, as an if condition does.
        return f"{head}({test} ? |({new_cond}) : |({old_cond})){old_code[old_end + 1:]}{comment}", ""

    # assign lhs = rhs;
    match = re.match(r"^(\s*assign\s+)(.*);$", old_code)
    if match:
        body = match.group(2)
        at = assign_at(body)
        if at < 0:
            return None, "no assignment found"
        lhs = body[:at + 1]
        if not re.match(r"^\s*assign\s+", new_code) or not new_code.endswith(";"):
            return None, "the new text is not an assign"
        new_body = re.sub(r"^\s*assign\s+", "", new_code)[:-1]
        if not new_body.startswith(lhs):
            return None, "the new text assigns another target"
        return f"{match.group(1)}{lhs} {test} ? ({new_body[len(lhs):].strip()}) : ({body[at + 1:].strip()});{comment}", ""

    # [label:] lhs = rhs; in a process or function
    match = re.match(r"^(\s*)((?:[A-Za-z_]\w*\s*:\s*)?)([A-Za-z_][^;]*;)$", old_code)
    if match:
        label, statement = match.group(2), match.group(3)
        first = re.match(r"[A-Za-z_]\w*", statement).group(0)
        at = assign_at(statement)
        if first in TYPES or at < 0 or statement[at + 1] == "=":
            return None, "not an assignment statement"
        new_match = re.match(r"^(\s*)((?:[A-Za-z_]\w*\s*:\s*)?)([A-Za-z_][^;]*;)$", new_code)
        if not new_match or new_match.group(2).strip() != label.strip():
            return None, "the new text changes the label"
        return f"{indent}{label}if {test} begin {new_match.group(3)} end else begin {statement} end{comment}", ""

    return None, "no rule for this line"


# ELABORATION-TIME FUNCTIONS
# A function that a parameter calls runs before any run-time select has a value.
def elaboration_functions(rtl):
    names = set()
    for base, _, files in os.walk(rtl):
        for name in files:
            if not name.endswith((".sv", ".svh")):
                continue
            text = open(os.path.join(base, name), encoding="utf-8").read()
            text = re.sub(r"//[^\n]*", "", text)
            for declaration in re.findall(r"\b(?:localparam|parameter)\b[^;]*;", text, re.S):
                names.update(re.findall(r"([A-Za-z_]\w*)\s*\(", declaration))
    return names


def enclosing_function(lines, index):
    for at in range(index, -1, -1):
        code = split_comment(lines[at])[0]
        if re.search(r"\bendfunction\b", code) and at != index:
            return None
        match = re.search(r"\bfunction\b.*?([A-Za-z_]\w*)\s*\(", code)
        if match:
            return match.group(1)
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", required=True, help="the copy of rtl/ to rewrite")
    parser.add_argument("--rows", required=True, help="id, number, file, line, old and new text, tab separated")
    args = parser.parse_args()
    rtl = os.path.abspath(args.rtl)
    elaborated = elaboration_functions(rtl)
    taken = set()
    texts = {}

    for raw in open(args.rows, encoding="utf-8"):
        row_id, number, file_name, line, old, new = raw.rstrip("\n").split("\t")
        path = os.path.join(rtl, file_name[4:] if file_name.startswith("rtl/") else file_name)
        if path not in texts:
            texts[path] = open(path, encoding="utf-8").read().split("\n")
        lines = texts[path]
        index = int(line) - 1
        function = enclosing_function(lines, index)
        if (path, index) in taken:
            reason = "another row of this build rewrote the line"
        elif lines[index] != old:
            reason = "the line does not hold the old text"
        elif function in elaborated:
            reason = f"{function} is evaluated at elaboration"
        else:
            text, reason = rewrite(old, new, int(number))
            if text is not None:
                lines[index] = text
                taken.add((path, index))
                print(f"{row_id}\tselect\t{number}")
                continue
        print(f"{row_id}\tbuild\t{reason}")

    for path, lines in texts.items():
        with open(path, "w", encoding="utf-8") as handle:
            handle.write("\n".join(lines))

    # The select package goes first in the copy's file list, ahead of every package that reads it.
    for name in ("udc_mutant_pkg.sv", "udc_mutant_select.cpp"):
        shutil.copy(os.path.join(HERE, name), os.path.join(rtl, name))
    top_list = os.path.join(rtl, "udc_top.f")
    entries = open(top_list, encoding="utf-8").read()
    with open(top_list, "w", encoding="utf-8") as handle:
        handle.write("rtl/udc_mutant_pkg.sv\nrtl/udc_mutant_select.cpp\n" + entries)
    return 0


if __name__ == "__main__":
    sys.exit(main())
