import difflib
import re
import sys
from pathlib import Path

# OPERATORS
# Tried in this order on a line, and the first that applies is used at its first place.
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("<", "<="),
    ("<=", "<"),
    (">", ">="),
    (">=", ">"),
    ("&&", "||"),
    ("||", "&&"),
    ("+", "-"),
    ("-", "+"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("~", ""),
    ("!", ""),
]

# Each pattern matches the operator alone, never part of a longer one (<<, <=, ++, +:, ->, !=).
PATTERNS = {
    "==": r"(?<![=!<>])==(?!=)",
    "!=": r"!=(?!=)",
    "<": r"(?<![<])<(?![<=])",
    "<=": r"(?<![<>=!])<=",
    ">": r"(?<![>\-=])>(?![>=])",
    ">=": r"(?<![>])>=",
    "&&": r"&&",
    "||": r"\|\|",
    "+": r"(?<!\+)\+(?![+:=])",
    "-": r"(?<![\-])-(?![\->:=])",
    "1'b1": r"(?<![\w'])1'b1(?!\w)",
    "1'b0": r"(?<![\w'])1'b0(?!\w)",
    "~": r"~",
    "!": r"!(?!=)",
}

UNIT_TEST = {
    "fgr_cmult.sv": "cmult",
    "fgr_cordic.sv": "cordic",
    "fgr_cordic_iter.sv": "cordic",
    "fgr_cordic_pre.sv": "cordic",
    "fgr_cordic_post.sv": "cordic",
    "fgr_div_iter.sv": "div",
    "fgr_fifo.sv": "fifo",
    "fgr_ram_1p.sv": "ram_macro",
    "fgr_ram_2p.sv": "ram_macro",
    "fgr_recip.sv": "recip",
    "fgr_recip_mul.sv": "recip",
}

# CANDIDATE RULES
SKIP_FILES = ("rtl/pkg/", "rtl/lib/sram/")
DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|byte|int|integer|longint|shortint|genvar|localparam|parameter|"
    r"typedef|input|output|inout|import|module|endmodule|function|endfunction|task|endtask|"
    r"struct|enum|union|package|endpackage)\b")
SKIP_STATEMENT = re.compile(r"^(for|foreach|while|repeat)\b|\$(display|error|fatal|warning|info)\b")
INSTANCE_PARAMETER = re.compile(r"^\.[A-Z][A-Z0-9_]*\s*\(")
CONTROL_NAME = re.compile(
    r"state|cnt|count|vld|valid|ready|rdy|ptr|busy|done|pend|_en\b|_en_|_we\b|_we_|"
    r"first|last|start|flag|sel")
LEADER = re.compile(r"^(?:end\s+)?(?:else\b\s*)?(?:assign\s+)?"
                    r"(?:(?:[A-Z\d][\w']*|default)(?:\s*,\s*[A-Z\d][\w']*)*\s*:(?!:)\s*)?")
LVALUE_TEXT = re.compile(r"^[\w.(){}, #']+$")
CONDITION = re.compile(r"^(?:end\s+)?(?:else\s+)?(?:if|case|unique\s+case|priority\s+case)\s*\(")
CONSTANT_BRACKET = re.compile(r"\[[^\]a-z]*\]")
CONSTANT_CAST = re.compile(r"\([^()a-z]*(?:\([^()a-z]*\)[^()a-z]*)*\)'|\$clog2\([^()]*\)")
RESET_TEST = re.compile(r"^(?:end\s+)?(?:else\s+)?if\s*\(\s*!i_rst_n\s*\)\s*(?:begin)?$")
STRING = re.compile(r'"(?:[^"\\]|\\.)*"')


def mask(text):
    # Keep offsets, so a found operator can be replaced in the original text.
    def blank(match):
        return "#" * len(match.group(0))
    text = STRING.sub(blank, text)
    text = CONSTANT_BRACKET.sub(lambda m: "[" + "#" * (len(m.group(0)) - 2) + "]", text)
    text = CONSTANT_CAST.sub(blank, text)
    return text


def assignment(masked):
    # Returns the lvalue name, where the lvalue starts, and the offset and width of its "=" or
    # "<=" at nesting depth 0, so that a nonblocking assignment is never taken for a comparison.
    depth = 0
    for position, char in enumerate(masked):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char in "<=":
            width = 2 if masked[position:position + 2] == "<=" else 1
            if char == "<" and width == 1:
                continue
            if char == "=" and (masked[position + 1:position + 2] == "="
                                or masked[position - 1:position] in list("<>=!~+-*/&|^%")):
                continue
            target = strip_condition(LEADER.sub("", masked[:position].strip()))
            start = len(masked[:position].rstrip()) - len(target)
            prefix = target
            while re.search(r"\[[^\[\]]*\]", prefix):
                prefix = re.sub(r"\[[^\[\]]*\]", "()", prefix)
            if prefix and LVALUE_TEXT.match(prefix):
                name = re.search(r"[A-Za-z_][\w.]*", prefix)
                return (name.group(0) if name else None), start, position, width
            return None, None, None, 0
    return None, None, None, 0


def strip_condition(prefix):
    match = re.match(r"^(?:if|while)\s*\(", prefix)
    if not match:
        return prefix
    inside = condition_text(prefix, match.end())
    return prefix[match.end() + len(inside) + 1:].strip()


def mutate(text):
    masked = mask(text)
    # The target of an assignment is never mutated, only its value and conditions.
    _, target_at, assign_at, width = assignment(masked)
    if assign_at is not None:
        end = assign_at + width
        masked = masked[:target_at] + "#" * (end - target_at) + masked[end:]
    for old, new in OPERATORS:
        match = re.search(PATTERNS[old], masked)
        if match:
            return text[:match.start()] + new + text[match.end():], old, new
    return None


def condition_text(code, start):
    depth = 1
    for position in range(start, len(code)):
        depth += {"(": 1, ")": -1}.get(code[position], 0)
        if depth == 0:
            return code[start:position]
    return code[start:]


def unit_test(path):
    name = Path(path).name
    if name in UNIT_TEST:
        return UNIT_TEST[name]
    return Path(path).parts[1]


def code_lines(path):
    # Yields (line number, stripped code, statement lvalue) for lines outside comments,
    # assertions, module headers and declarations.
    in_block_comment = False
    in_header = False
    in_assertions = 0
    statement_lvalue = None
    statement_open = False
    for number, raw in enumerate(Path(path).read_text().splitlines(), start=1):
        line = raw
        if in_block_comment:
            if "*/" not in line:
                continue
            line = line.split("*/", 1)[1]
            in_block_comment = False
        line = STRING.sub(lambda m: "#" * len(m.group(0)), line)
        if "/*" in line:
            before, after = line.split("/*", 1)
            if "*/" not in after:
                in_block_comment = True
            line = before + " " * (len(line) - len(before))
        if "//" in line:
            line = line[:line.index("//")]
        code = raw[:len(line)].strip()
        if not code:
            continue

        if code.startswith("`ifndef SYNTHESIS"):
            in_assertions += 1
            continue
        if in_assertions:
            if code.startswith("`ifdef") or code.startswith("`ifndef"):
                in_assertions += 1
            elif code.startswith("`endif"):
                in_assertions -= 1
            continue
        if code.startswith("`"):
            continue

        if re.match(r"^module\b", code):
            in_header = True
        if in_header:
            if code.endswith(");"):
                in_header = False
            continue

        if not statement_open:
            statement_lvalue = assignment(mask(code))[0]
            declaration = DECLARATION.match(code) is not None
        statement_open = not (code.endswith(";") or code.endswith("begin") or code.endswith("end")
                              or re.search(r"\bbegin\s*:\s*\w+$", code) is not None
                              or code.endswith(":") or CONDITION.match(code) is not None
                              and code.endswith(")"))
        if declaration or SKIP_STATEMENT.search(code) or INSTANCE_PARAMETER.match(code):
            continue
        # Left out because an inverted reset holds the unit in reset, which every test sees.
        if RESET_TEST.match(code):
            continue
        if re.search(r"\b(assert|assume|cover|property|sequence)\b", code):
            continue
        yield number, code, statement_lvalue


def candidates(root):
    for path in sorted(Path(root, "rtl").rglob("*.sv")):
        relative = path.relative_to(root).as_posix()
        if relative.startswith(SKIP_FILES):
            continue
        if "Generated by" in "".join(path.read_text().splitlines(keepends=True)[:3]):
            continue
        for number, code, lvalue in code_lines(path):
            result = mutate(code)
            if result is None:
                continue
            condition = CONDITION.match(code)
            if condition and not re.search(r"\b[a-z]\w*", condition_text(code, condition.end())):
                continue  # generate condition on parameters only
            control = (relative.startswith("rtl/ctl/") or condition is not None
                       or (lvalue is not None and CONTROL_NAME.search(lvalue) is not None))
            kind = "control" if control else "datapath"
            yield kind, relative, number, code, result[0], unit_test(relative)


# APPLY
def read_table(table):
    rows = []
    for line in Path(table).read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        rows.append(line.split("\t"))
    return rows


def apply(table, mutant_id, copy_root):
    row = next((r for r in read_table(table) if r[0] == mutant_id), None)
    if row is None or row[0] == "id":
        print(f"mutant {mutant_id}: not in the table")
        return 2
    _, _, file, hint, old, new, _ = row[:7]
    target = Path(copy_root, file)
    if not target.exists():
        print(f"mutant {mutant_id}: line gone ({file} missing)")
        return 3
    lines = target.read_text().splitlines(keepends=True)
    found = [index for index, text in enumerate(lines) if text.strip() == old]
    if not found:
        print(f"mutant {mutant_id}: line gone in {file}")
        return 3
    index = min(found, key=lambda i: abs(i + 1 - int(hint)))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    mutated = lines[:index] + [indent + new + "\n"] + lines[index + 1:]
    target.write_text("".join(mutated))
    sys.stdout.writelines(difflib.unified_diff(lines, mutated, "a/" + file, "b/" + file))
    return 0


def set_status(table, mutant_id, status):
    text = Path(table).read_text().splitlines(keepends=True)
    for index, line in enumerate(text):
        fields = line.rstrip("\n").split("\t")
        if not line.startswith("#") and fields[0] == mutant_id:
            fields += [""] * (8 - len(fields))
            fields[7] = status
            text[index] = "\t".join(fields) + "\n"
    Path(table).write_text("".join(text))


def main(argv):
    command = argv[1]
    if command == "list":
        for row in candidates(argv[2]):
            print("\t".join(str(field) for field in row))
        return 0
    if command == "apply":
        return apply(argv[2], argv[3], argv[4])
    if command == "status":
        set_status(argv[2], argv[3], argv[4])
        return 0
    print(f"unknown command {command}")
    return 2


if __name__ == "__main__":
    sys.exit(main(sys.argv))
