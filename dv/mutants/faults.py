#!/usr/bin/env python3
import re
import sys
import zlib

DECLARATIONS = {
    "module", "endmodule", "package", "endpackage", "interface", "endinterface", "input", "output",
    "inout", "parameter", "localparam", "logic", "wire", "reg", "bit", "byte", "int", "integer",
    "longint", "shortint", "typedef", "import", "export", "genvar", "function", "endfunction",
    "task", "endtask", "enum", "struct", "union", "var", "const", "string", "real", "always_ff",
    "always_comb", "always_latch", "always", "initial", "final", "for", "generate", "endgenerate",
    "begin", "end", "endcase", "default", "automatic", "static",
}
CHECKS = re.compile(r"\b(assert|assume|cover|restrict|expect)\b|\$(error|fatal|warning|info|display)\b")
CONTROL_NAME = re.compile(
    r"valid|ready|state|(^|_)st($|_)|(^|_)en($|_)|enable|cnt|count|ptr|full|empty|flag|busy|done"
    r"|pend|wrap|start|last|first|req|ack|push|pop|clear|flush|stall|(^|_)(we|re|ce)($|_)|sel"
    r"|bypass|room|credit|grant|idle|phase|swap|active|timer"
)
USER_DECL = re.compile(r"^[A-Za-z_]\w*(::\w+)?(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*\s*(\[[^\]]*\]\s*)*(,\s*\w+\s*(\[[^\]]*\]\s*)*)*;$")


# CANDIDATE LINES
def code_lines(text):
    lines = text.split("\n")
    if "generated" in "\n".join(lines[:2]).lower():
        return
    in_block = in_ports = in_check = in_prop = coverage_off = skip_statement = False
    guards = []
    depth = 0
    prev = ";"
    for number, raw in enumerate(lines, 1):
        code = raw
        if in_block:
            if "*/" not in code:
                continue
            code, in_block = code.split("*/", 1)[1], False
        if "verilator coverage_off" in raw:
            coverage_off = True
        if "verilator coverage_on" in raw:
            coverage_off = False
        code = re.sub(r"/\*.*?\*/", " ", code)
        if "/*" in code:
            code, in_block = code.split("/*", 1)[0], True
        code = code.split("//", 1)[0].strip()

        # simulation-only text
        directive = re.match(r"`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", code)
        if directive:
            kind, name = directive.groups()
            if kind in ("ifdef", "ifndef"):
                guards.append((name == "SYNTHESIS", kind == "ifndef" and name == "SYNTHESIS"))
            elif kind in ("else", "elsif") and guards:
                synthesis, skipping = guards[-1]
                guards[-1] = (synthesis, synthesis and not skipping)
            elif kind == "endif" and guards:
                guards.pop()
            continue
        if not code or any(skipping for _, skipping in guards) or coverage_off or code.startswith("`"):
            continue

        # port lists
        first = re.match(r"[\w$]*", code).group(0)
        if first in ("module", "function", "task"):
            in_ports = True
        if in_ports:
            if re.search(r"\)\s*;$", code):
                in_ports = False
            prev, skip_statement = ";", True
            continue

        # checks
        if re.match(r"(property|sequence)\b", code):
            in_prop = True
        if in_prop:
            in_prop = not re.match(r"(endproperty|endsequence)\b", code)
            prev = ";"
            continue
        if CHECKS.search(code):
            in_check = True
        if in_check:
            in_check = not (code.endswith(";") and depth + code.count("(") - code.count(")") <= 0)
            prev = ";"
            continue

        # statements
        continuing = depth > 0 or not re.search(r"(;|\b(begin|end)(\s*:\s*\w+)?|\belse|\bendcase|\)|:)$", prev)
        depth = max(0, depth + code.count("(") - code.count(")"))
        prev = code
        if continuing:
            if not skip_statement:
                yield number, raw, code, True
            continue
        skip_statement = (
            bool(re.match(r"(end\s+)?(else\s+)?if\s*\(\s*!?\s*rst\w*\s*\)", code))
            or first in DECLARATIONS and not re.match(r"end\s+else\s+if\b", code)
            or code.startswith((".", ")", "(", "#", "}"))
            or bool(re.search(r"begin\s*:\s*g_\w+$", code))
            or bool(re.match(r"^[\w:]+(\s*#\s*\(|\s+\w+\s*\()?$", code))
            or bool(re.match(r"^\w+\s*:$", code))
            or "=" not in code and bool(USER_DECL.match(code))
        )
        following = next((line.strip() for line in lines[number:] if line.strip()), "")
        if re.match(r"begin\s*:\s*g_", following):
            skip_statement = True
        if not skip_statement:
            yield number, raw, code, False


# REGIONS AND CLASS
def matching(text, start, open_char="(", close_char=")"):
    level = 0
    for index in range(start, len(text)):
        if text[index] == open_char:
            level += 1
        elif text[index] == close_char:
            level -= 1
            if level == 0:
                return index
    return -1


def assignment(text):
    level = 0
    for index, char in enumerate(text):
        if char in "([{":
            level += 1
        elif char in ")]}":
            level -= 1
        elif char == "=" and level == 0:
            before = text[index - 1] if index else ""
            after = text[index + 1] if index + 1 < len(text) else ""
            if after == "=" or before in "=!>":
                continue
            if before == "<":
                return index - 1, index + 1
            return index, index + 1
    return None


def regions(code, continuing):
    spans, lhs, condition = [], "", ""
    if continuing:
        return [(0, len(code))], "", ""
    start = 0
    head = re.match(r"((end\s+)?else\s+)?if\s*\(|(unique\s+|priority\s+)?case\s*\(", code)
    if head:
        close = matching(code, head.end() - 1)
        end = close + 1 if close >= 0 else len(code)
        spans.append((head.end() - 1, end))
        condition = code[head.end() - 1:end]
        start = end
    rest = code[start:]
    label = re.match(r"([^?=:\[]*[^:\[]):(?!:)\s*", rest)
    if not head and label and not rest.startswith("assign") and not label.group(1).strip().startswith("default"):
        spans.append((start, start + len(label.group(1))))
        condition = label.group(1)
        start += label.end()
        rest = code[start:]
    keyword = re.match(r"\s*(assign|return)\b", rest)
    if keyword:
        start += keyword.end()
        rest = code[start:]
    found = assignment(rest)
    if found:
        lhs = rest[: found[0]].strip()
        spans.append((start + found[1], len(code)))
    elif keyword:
        spans.append((start, len(code)))
    return spans, lhs, condition


def control_name(text):
    return any(CONTROL_NAME.search(word) for word in re.findall(r"[A-Za-z_]\w*", text))


def is_control(code, spans, lhs, condition):
    name = re.sub(r"\[.*", "", lhs).split(".")[-1].strip()
    if name and CONTROL_NAME.search(name):
        return True
    text = " ".join(code[start:end] for start, end in spans)
    if re.search(r"&&|\|\||==|!=", text):
        return True
    if condition and (re.fullmatch(r"\(\s*!?\s*[\w.\[\]]+\s*\)", condition.strip()) or not re.search(r"[<>]", condition)):
        return True
    return bool(re.search(r"(?<![<>])[<>](?![<>])", text)) and control_name(text)


# OPERATORS
def binary_before(text, index):
    left = text[:index].rstrip()
    return bool(left) and (left[-1].isalnum() or left[-1] in "_)]}'")


def sized_step(match):
    size, signed, base, digits = match.groups()
    radix = {"d": 10, "h": 16, "b": 2, "o": 8}[base.lower()]
    try:
        value = int(digits.replace("_", ""), radix)
    except ValueError:
        return None
    value = value + 1 if value == 0 else value - 1
    text = {10: str(value), 16: format(value, "x"), 2: format(value, "b"), 8: format(value, "o")}[radix]
    return f"{size}'{signed}{base}{text.zfill(len(digits.replace('_', '')))}"


def ternary_swap(text, start, end):
    question = text.find("?", start, end)
    if question < 0 or text.find("?", question + 1, end) >= 0:
        return None
    level, colon, stop = 0, -1, end
    for index in range(question + 1, end):
        char = text[index]
        if char in "([{":
            level += 1
        elif char in ")]}":
            if level == 0:
                stop = index
                break
            level -= 1
        elif char == ":" and level == 0 and colon < 0 and text[index + 1:index + 2] != ":" and text[index - 1] != ":":
            colon = index
        elif char in ";," and level == 0:
            stop = index
            break
    if colon < 0 or stop == end and not text.rstrip().endswith(";"):
        return None
    first, second = text[question + 1:colon].strip(), text[colon + 1:stop].strip()
    if not first or not second or first == second:
        return None
    return question, stop, f"? {second} : {first}" + (" " if text[stop - 1] == " " else "")


OPERATORS = [
    ("==", r"(?<![=!<>])==(?!=)", lambda m, t: "!="),
    ("!=", r"!=(?!=)", lambda m, t: "=="),
    ("<=", r"(?<![<=!>])<=", lambda m, t: "<"),
    (">=", r"(?<![>=!<])>=", lambda m, t: ">"),
    ("<", r"(?<![<])<(?![<=])", lambda m, t: "<="),
    (">", r"(?<![>\-=])>(?![>=])", lambda m, t: ">="),
    ("&&", r"&&", lambda m, t: "||"),
    ("||", r"\|\|", lambda m, t: "&&"),
    ("+", r"(?<![+])\+(?![+:])", lambda m, t: "-" if binary_before(t, m.start()) else None),
    ("-", r"(?<![\-])-(?![\-:>])", lambda m, t: "+" if binary_before(t, m.start()) else None),
    ("1'b", r"\b1'b([01])\b", lambda m, t: "1'b0" if m.group(1) == "1" else "1'b1"),
    ("drop !", r"!(?!=)", lambda m, t: ""),
    ("drop ~", r"~(?![&|^])", lambda m, t: ""),
    ("fill", r"(?<![\w'])'([01])\b", lambda m, t: "'1" if m.group(1) == "0" else "'0"),
    ("const", r"\b(\d+)'([sS]?)([dDhHbBoO])([0-9a-fA-F_]+)\b",
     lambda m, t: None if m.group(1) == "1" and m.group(3) in "bB" else sized_step(m)),
    ("const", r"(?<![\w'$.\[])(\d+)(?![\w'.\]])", lambda m, t: str(int(m.group(1)) + 1 if m.group(1) == "0" else int(m.group(1)) - 1)),
    ("index", r"\[(\d+)\]", lambda m, t: f"[{int(m.group(1)) - 1 if int(m.group(1)) else 1}]"),
]


def masked(code):
    spans = []
    for match in re.finditer(r"\[", code):
        close = matching(code, match.start(), "[", "]")
        if close > 0 and ":" in code[match.start():close]:
            spans.append((match.start(), close))
    for match in re.finditer(r"\{\s*(\([^{}]*\)|\w+)\s*\{", code):
        spans.append((match.start(1), match.end(1) - 1))
    for match in re.finditer(r"\w+'\(|\w+\s*\*\*|\([^()]*\)'\(", code):
        spans.append((match.start(), match.end() - 1))
    return spans


def sites(code, spans, condition):
    found = []
    hidden = masked(code)
    for start, end in spans:
        part = code[start:end]
        for name, pattern, replace in OPERATORS:
            for match in re.finditer(pattern, part):
                new = replace(match, part)
                where = start + match.start()
                if new is not None and not any(low <= where <= high for low, high in hidden):
                    found.append((where, start + match.end(), new))
        swap = ternary_swap(code, start, end)
        if swap:
            found.append(swap)
    head = re.match(r"((end\s+)?else\s+)?if\s*\(", code)
    if head and condition:
        close = matching(code, head.end() - 1)
        if close > 0:
            inner = code[head.end():close]
            found.append((head.end(), close, f"!({inner})"))
    return found


def main():
    seed = sys.argv[1]
    for path in sys.argv[2:]:
        with open(path, encoding="utf-8") as handle:
            text = handle.read()
        statement_control = False
        for number, raw, code, continuing in code_lines(text):
            spans, lhs, condition = regions(code, continuing)
            control = is_control(code, spans, lhs, condition)
            statement_control = control or continuing and statement_control
            options = sites(code, spans, bool(condition))
            new = ""
            body = raw.lstrip()
            if options and "\t" not in raw and body.startswith(code):
                options.sort()
                start, end, replacement = options[zlib.crc32(f"{seed}:{path}:{number}".encode()) % len(options)]
                new = (body[:start] + replacement + body[end:]).strip()
            kind = "control" if statement_control else "data"
            print(f"{path}\t{number}\t{kind}\t{raw.strip()}\t{new}")


if __name__ == "__main__":
    main()
