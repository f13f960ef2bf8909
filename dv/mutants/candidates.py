#!/usr/bin/env python3
"""Lists the mutant candidate lines of the RTL, or the lines of logic per unit.

candidates.py REV shares       unit, statement lines, mutants, control, datapath
candidates.py REV list UNIT    file, line, class and text of every candidate
REV is a git revision, so a draw can be repeated on the RTL it was made on.
"""
import re
import subprocess
import sys

# UNITS
# Files are grouped as the microarchitecture notes group them. The RAM
# wrappers and ob_daisy (the first-free chain shared by seven units) belong
# to no unit and draw no mutant.
UNITS = [
    ("ingress", ["ob_ingress", "ob_check", "ob_msg_fifo", "ob_hash"]),
    ("idir", ["ob_idir", "ob_tick_calc"]),
    ("hzd", ["ob_hzd"]),
    ("otab", ["ob_otab", "ob_cam"]),
    ("rebuild", ["ob_rebuild"]),
    ("cold", ["ob_cold", "ob_cold_record", "ob_cold_rows"]),
    ("side", ["ob_side", "ob_side_acc", "ob_side_decide", "ob_side_lane",
              "ob_side_update", "ob_rank", "ob_record_format", "ob_side_report"]),
    ("hot", ["ob_hot", "ob_hot_engine"]),
    ("pub", ["ob_pub", "ob_outq"]),
    ("migr", ["ob_migr"]),
    ("rescan", ["ob_rescan", "ob_rescan_array", "ob_rescan_collect", "ob_rescan_queue"]),
    ("csr", ["ob_csr"]),
    ("top", ["ob_top"]),
]

# CLASSIFICATION
# Conditions and case items are control. An assignment is control when its
# target names a handshake, an enable, a state, a counter or a pointer, or
# when it has no select and its right side is a logical or compare term.
CONTROL_NAME = re.compile(
    r"valid|ready|enable|_en\b|_en_|state|busy|hold|stall|wait|count|credit|"
    r"ptr|head|tail|full|empty|grant|_req|req_|ack|done|start|pending|park|"
    r"phase|fire|push|pop|idle|init|abort|flush|issue|owed|phase|active|run|"
    r"kill|stop|step|go\b|ok\b|_ok|sel|cursor|lap|turn|open|live|fault|"
    r"held|any|urgent")
LOGIC = re.compile(r"&&|\|\||==|!=|[<>]=?(?![<>])")
DECL = re.compile(r"^(input|output|inout|reg|integer|genvar|localparam|parameter|"
                  r"module|endmodule|function|endfunction|task|endtask|generate|"
                  r"endgenerate|`|for\b|while\b|always|initial|end|begin|else\s*begin|"
                  r"\.|\)|/\*|\*)")
WIRE_ASSIGN = re.compile(r"^wire\b[^=]*?\b(\w+)\s*(\[[^\]]*\])?\s*=[^=]")
ASSIGN = re.compile(r"^(assign\s+)?([A-Za-z_]\w*)\s*(\[[^=]*?\])*\s*(<=|=)(?!=)")
COND = re.compile(r"^(if|else\s+if|case[xz]?)\s*\(")
CASE_ITEM = re.compile(r"^(default|[\w`']+(\s*,\s*[\w`']+)*)\s*:(?!:)")


def source(rev, name):
    return subprocess.run(["git", "show", "%s:rtl/%s.v" % (rev, name)],
                          check=True, capture_output=True, text=True).stdout.split("\n")


def classify(text):
    if text.startswith("wire"):
        match = WIRE_ASSIGN.match(text)
        if not match:
            return None
        target = match.group(1)
        right = text.split("=", 1)[1]
    elif DECL.match(text):
        return None
    elif COND.match(text):
        return "control"
    elif ASSIGN.match(text):
        target = ASSIGN.match(text).group(2)
        right = text[ASSIGN.match(text).end():]
    elif CASE_ITEM.match(text) and "?" not in text.split(":")[0]:
        return "control"
    else:
        return None
    if CONTROL_NAME.search(target):
        return "control"
    if "?" not in right and LOGIC.search(right):
        return "control"
    return "datapath"


def candidates(rev, unit):
    rows = []
    for name in dict(UNITS)[unit]:
        lines = source(rev, name)
        stripped = [line.split("//")[0].strip() for line in lines]
        in_block = False
        for number, line in enumerate(lines, 1):
            text = line.strip()
            if in_block:
                in_block = "*/" not in text
                continue
            if text.startswith("/*"):
                in_block = "*/" not in text
                continue
            if not text or text.startswith("//"):
                continue
            kind = classify(text)
            # The fault is applied by matching the whole line, so it must be
            # unique in its file.
            if kind and sum(1 for other in lines if other.strip() == text) == 1:
                rows.append("rtl/%s.v\t%d\t%s\t%s" % (name, number, kind, text))
    return rows


# SHARES
# A unit's size is its number of statement lines (the candidates of both
# classes), because ob_top is mostly declarations and port connections. The
# mutants are shared by largest remainder. A unit with an odd share gives its
# extra mutant to control and datapath in turn, so each class gets half.
MUTANTS = 30


def shares(rev):
    sizes = [(unit, len(candidates(rev, unit))) for unit, _ in UNITS]
    total = sum(size for _, size in sizes)
    quota = [MUTANTS * size / total for _, size in sizes]
    count = [int(q) for q in quota]
    order = sorted(range(len(sizes)), key=lambda k: (count[k] - quota[k], k))
    for k in order[:MUTANTS - sum(count)]:
        count[k] += 1
    rows = []
    extra_control = True
    for k, (unit, size) in enumerate(sizes):
        control = count[k] // 2
        if count[k] % 2:
            control += 1 if extra_control else 0
            extra_control = not extra_control
        rows.append((unit, size, count[k], control, count[k] - control))
    return rows


def main():
    rev, mode = sys.argv[1], sys.argv[2]
    if mode == "shares":
        for unit, size, total, control, datapath in shares(rev):
            print("%s\t%d\t%d\t%d\t%d" % (unit, size, total, control, datapath))
    elif mode == "list":
        for row in candidates(rev, sys.argv[3]):
            print(row)
    else:
        sys.exit("unknown mode %s" % mode)


if __name__ == "__main__":
    main()
