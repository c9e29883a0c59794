#!/usr/bin/env python3
"""Candidate lines and one-token faults for the mutant draw."""

import re
import subprocess
import sys

CONTROL_WORDS = {
    "state", "valid", "ready", "en", "enable", "cnt", "count", "counter", "flag", "pending",
    "busy", "flush", "hold", "lock", "locked", "sel", "strobe", "stb", "last", "full", "empty",
    "ptr", "req", "request", "ack", "done", "start", "mode", "swap", "write", "read", "wr", "rd",
    "we", "err", "error", "overflow", "event", "events", "irq", "mark", "settle", "defect",
    "erase", "erasure", "sync", "slip", "wait", "timer", "phase", "level", "drop", "active",
    "penable", "psel", "pwrite", "pready", "pslverr", "toggle", "tvalid", "tready", "tlast",
    "run", "flywheel", "realign", "status", "found", "missed", "tag", "clear", "wrap", "gap",
}

DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|int|integer|input|output|inout|parameter|localparam|typedef|"
    r"module|endmodule|import|genvar|function|endfunction|task|endtask|automatic|\w+_[te])\b")
SKIPPED = re.compile(r"^(\.|for\b|\)|#\()|\brst_ni\b|\$(error|fatal|display|info|warning)\b")
NUMBER_SIZED = re.compile(r"(\d+)'([sS]?)([bdhBDH])([0-9a-fA-F_]+)")
NUMBER_PLAIN = re.compile(r"(?<![\w'$.])(\d+)(?![\w'.])")
IF_CONDITION = re.compile(r"\bif \(")


def outside_brackets(text, position):
    return text[:position].count("[") == text[:position].count("]")


def plus_one(text):
    for match in NUMBER_SIZED.finditer(text):
        width, sign, base, digits = match.groups()
        radix = {"b": 2, "d": 10, "h": 16}[base.lower()]
        value = (int(digits.replace("_", ""), radix) + 1) % (1 << int(width))
        digits = {2: f"{value:0{int(width)}b}", 10: str(value), 16: f"{value:x}"}[radix]
        return text[:match.start()] + f"{width}'{sign}{base}{digits}" + text[match.end():]
    for match in NUMBER_PLAIN.finditer(text):
        if outside_brackets(text, match.start()):
            return text[:match.start()] + str(int(match.group(1)) + 1) + text[match.end():]
    return text


def index_shift(text):
    match = re.search(r"\[(\d+)\]", text)
    if not match:
        return text
    return text[:match.start()] + f"[{int(match.group(1)) ^ 1}]" + text[match.end():]


def invert_if(text):
    match = IF_CONDITION.search(text)
    if not match:
        return text
    start = match.end() - 1
    depth = 0
    for position in range(start, len(text)):
        depth += {"(": 1, ")": -1}.get(text[position], 0)
        if depth == 0:
            inner = text[start + 1:position]
            return text[:start] + f"(!({inner}))" + text[position + 1:]
    return text


def substitute(pattern, replacement):
    return lambda text: re.sub(pattern, replacement, text, count=1)


# fixed operator list, in table order
OPERATORS = {
    "eq_to_ne": substitute(r" == ", " != "),
    "ne_to_eq": substitute(r" != ", " == "),
    "lt_to_le": substitute(r" < ", " <= "),
    "gt_to_ge": substitute(r" > ", " >= "),
    "ge_to_gt": substitute(r" >= ", " > "),
    "add_to_sub": substitute(r" \+ ", " - "),
    "sub_to_add": substitute(r" - ", " + "),
    "and_to_or": substitute(r" & ", " | "),
    "or_to_and": substitute(r" \| ", " & "),
    "land_to_lor": substitute(r" && ", " || "),
    "lor_to_land": substitute(r" \|\| ", " && "),
    "xor_to_or": substitute(r" \^ ", " | "),
    "ashr_to_shr": substitute(r" >>> ", " >> "),
    "shift_swap": lambda text: re.sub(r" (<<|>>) ",
                                      lambda m: " >> " if m.group(1) == "<<" else " << ",
                                      text, count=1),
    "not_dropped": substitute(r"(?<![\w)\]])[!~](?![=&|^])", ""),
    "if_inverted": invert_if,
    "const_plus_one": plus_one,
    "index_shifted": index_shift,
    "reset_flipped": lambda text: re.sub(r"(?<![\w'])(1'b|')([01])(?![\w'])",
                                         lambda m: m.group(1) + str(1 - int(m.group(2))),
                                         text, count=1),
}


def split_code(line):
    code = re.sub(r"/\*.*?\*/", "", line)
    return code.split("//", 1)[0].rstrip()


def kind(code):
    if re.search(r"\b(if|case|unique|priority)\b", code):
        return "control"

    # counters and single-bit flags
    target = re.match(r"(?:assign\s+)?([\w.]+?)(?:_[dq])?(?:\[[^\]]*\])*\s*<?=", code)
    if target and re.search(rf"\b{re.escape(target.group(1))}(_q)?\b[^;]*\s[+-]\s", code[target.end():]):
        return "control"
    if re.search(r"<?= 1'b[01];$", code):
        return "control"
    words = {part for name in re.findall(r"[A-Za-z_]\w*", code) for part in name.lower().split("_")}
    return "control" if words & CONTROL_WORDS else "datapath"


def candidates(path, text):
    macro_depth = 0
    in_comment = False
    for number, line in enumerate(text.splitlines(), 1):
        stripped = line.strip()
        if in_comment:
            in_comment = "*/" not in stripped
            continue
        if stripped.startswith("/*") and "*/" not in stripped:
            in_comment = True
            continue
        code = split_code(stripped)
        if code.startswith("`") or macro_depth > 0:
            macro_depth += code.count("(") - code.count(")")
            continue
        if not code or "\t" in line or DECLARATION.match(code) or SKIPPED.search(code):
            continue
        operators = [name for name, apply in OPERATORS.items() if apply(code) != code]
        if operators:
            yield path, number, kind(code), ",".join(operators), stripped


def apply(operator, line):
    code, comment = (line.split("//", 1) + [None])[:2]
    result = OPERATORS[operator](code)
    return result if comment is None else f"{result}//{comment}"


def main():
    if sys.argv[1] == "list":
        for path in sys.argv[2:]:
            text = subprocess.run(["git", "show", f"HEAD:{path}"], check=True,
                                  capture_output=True, text=True).stdout
            for row in candidates(path, text):
                print("\t".join(map(str, row)))
    elif sys.argv[1] == "apply":
        print(apply(sys.argv[2], sys.argv[3]))


if __name__ == "__main__":
    main()
