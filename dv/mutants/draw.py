#!/usr/bin/env python3
# Mutant line draw

import argparse
import csv
import hashlib
import random
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.csv"
COLUMNS = ["id", "file", "line", "kind", "operator", "old", "new", "test", "params", "seed",
           "waived", "removed"]

# Wrappers stand in for macros, synchronizers and the top, which has no unit test
EXCLUDED = re.compile(r"rcz_(ram_\w+|reset_sync|top)\.sv$|_pkg\.sv$")

OPERATORS = ["invert_if", "drop_not", "swap_equality", "and_to_or", "drop_or_term",
             "swap_relational", "off_by_one", "swap_add_sub", "stuck_enable"]

# Name parts that mark control state: handshakes, enables, FSMs, counters and pointers
CONTROL_WORDS = {
    "valid", "ready", "en", "enable", "state", "step", "count", "counter", "cnt", "ptr",
    "pointer", "busy", "full", "empty", "start", "done", "stall", "fire", "go", "grant",
    "pick", "sel", "select", "pending", "idle", "credit", "credits", "head", "tail", "level",
    "kill", "drop", "abort", "take", "push", "pop", "accept", "quiet", "hold", "wait", "timer",
    "retry", "last", "first", "issue", "advance", "stale", "live", "passed", "reached", "write",
    "wr", "rd", "read", "load", "clear", "init", "active", "rr", "lock", "blocked", "block",
    "flush", "rewind", "settle", "inc", "dec", "turn", "owner", "reset", "ok", "hit", "match",
    "send", "feed", "request", "inflight",
}
ENABLE_WORDS = {
    "valid", "ready", "en", "enable", "fire", "take", "push", "pop", "accept", "start", "go",
    "grant", "kill", "drop", "stall", "hold", "write", "load", "clear", "advance", "issue",
    "done", "busy", "pick", "pending", "active", "live", "passed", "reached", "quiet", "stale",
    "reset", "send", "feed", "request",
}
DATA_WORDS = {
    "data", "addr", "address", "len", "length", "psn", "qpn", "opcode", "op", "tag", "row",
    "item", "entry", "job", "beat", "keep", "crc", "icrc", "csum", "checksum", "key", "value",
    "id", "index", "idx", "payload", "header", "frame", "desc", "offset", "line", "bytes",
    "status", "gen", "cqe", "wqe", "cfg", "config", "info", "kind", "reason", "cause", "msn",
    "ssn", "lsn", "base", "size", "sum", "word", "mask", "lanes", "event", "code", "result",
}
# Stage and timing suffixes say nothing about the role of a signal
SUFFIX = re.compile(r"^(q|d|n|s\d+|a\d+|m\d+|fx|next|new|now|reg)$")


def classify(subject, enum_names):
    # Return (control, enable) for an assigned or connected name
    plain = re.sub(r"\[[^\]]*\]", "", subject)
    base = plain.split(".")[0]
    words = [word for word in re.split(r"[_.]", plain.lower()) if word]
    last_words = [word for word in re.split(r"_", plain.split(".")[-1].lower()) if word]
    while len(last_words) > 1 and SUFFIX.match(last_words[-1]):
        last_words.pop()
    last = last_words[-1] if last_words else ""
    if base in enum_names and "." not in plain:
        return True, False
    if last in DATA_WORDS:
        return False, False
    control = last in CONTROL_WORDS or any(word in CONTROL_WORDS for word in words)
    enable = any(word in ENABLE_WORDS for word in words)
    return control, enable


KEYWORDS = {
    "assign", "always", "always_ff", "always_comb", "always_latch", "begin", "end", "else",
    "if", "case", "casez", "unique", "priority", "endcase", "for", "foreach", "return",
    "default", "module", "endmodule", "function", "endfunction", "task", "endtask", "generate",
    "endgenerate", "import", "posedge", "negedge", "or", "and", "not",
}
DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|int|integer|byte|shortint|longint|localparam|parameter|typedef|"
    r"input|output|inout|genvar|struct|enum|automatic|const|var|import|module|endmodule|"
    r"function|endfunction|task|endtask|always_ff|always|always_comb|initial|final|for|"
    r"endcase|default:\s*;)\b")

TOKEN = re.compile(r"""
    (?P<number>\d*\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-F_xXzZ?]+|'[01xzXZ](?![\w{(])|\d[\d_]*)
  | (?P<name>[A-Za-z_$][\w$]*(::[A-Za-z_][\w$]*)?)
  | (?P<string>"([^"\\]|\\.)*")
  | (?P<op>===|!==|<<<|>>>|<<=|>>=|->|\+:|-:|\*\*|<=|>=|==|!=|&&|\|\||<<|>>|\+\+|--|
            \+=|-=|\|=|&=|\^=|~&|~\||~\^|\^~|'\{|'\(|[-+*/%<>=!~&|^?:;,.(){}\[\]#@'])
  | (?P<space>\s+)
""", re.VERBOSE)

OPERAND_END = {"name", "number", "string"}
CLOSERS = {")", "]", "}"}


def tokenize(code):
    tokens = []
    position = 0
    while position < len(code):
        match = TOKEN.match(code, position)
        if not match:
            return None
        if match.lastgroup != "space":
            tokens.append((match.lastgroup, match.group(), match.start(), match.end()))
        position = match.end()
    return tokens


def strip_comment(text, in_block):
    out = []
    index = 0
    while index < len(text):
        if in_block:
            close = text.find("*/", index)
            if close < 0:
                return "".join(out), True
            index = close + 2
            in_block = False
            out.append(" ")
        elif text.startswith("//", index):
            break
        elif text.startswith("/*", index):
            in_block = True
            index += 2
        elif text[index] == '"':
            close = index + 1
            while close < len(text) and text[close] != '"':
                close += 2 if text[close] == "\\" else 1
            out.append(text[index:close + 1])
            index = close + 1
        else:
            out.append(text[index])
            index += 1
    return "".join(out), in_block


def is_operand_end(token):
    return token is not None and (token[0] in OPERAND_END or token[1] in CLOSERS)


def matching_close(tokens, index):
    pairs = {"(": ")", "[": "]", "{": "}", "'{": "}", "'(": ")"}
    depth = 0
    for position in range(index, len(tokens)):
        text = tokens[position][1]
        if text in pairs:
            depth += 1
        elif text in CLOSERS:
            depth -= 1
            if depth == 0:
                return position
    return None


def operand_end(tokens, start, stops):
    # Scan the right operand of a binary operator until a weaker operator or a closer
    depth = 0
    position = start
    while position < len(tokens):
        text = tokens[position][1]
        if text in ("(", "[", "{", "'{", "'("):
            depth += 1
        elif text in CLOSERS:
            if depth == 0:
                return position
            depth -= 1
        elif depth == 0 and (text in stops or text in (";", ",", "?", ":")):
            return position
        position += 1
    return None


def cast_ranges(tokens):
    # Tokens inside a cast width such as (W + 1)'(x) or 16'(x) change a type, not a value
    inside = set()
    for index, token in enumerate(tokens):
        if token[1] == "'(" and index > 0:
            previous = tokens[index - 1]
            if previous[1] == ")":
                depth = 0
                for back in range(index - 1, -1, -1):
                    if tokens[back][1] == ")":
                        depth += 1
                    elif tokens[back][1] == "(":
                        depth -= 1
                    inside.add(back)
                    if depth == 0:
                        break
            else:
                inside.add(index - 1)
    return inside


def literal_shift(text, rng):
    match = re.fullmatch(r"(\d*)\s*'([sS]?)([bBoOdDhH])\s*([0-9a-fA-F_]+)", text)
    if match:
        width = int(match.group(1)) if match.group(1) else 32
        base = {"b": 2, "o": 8, "d": 10, "h": 16}[match.group(3).lower()]
        value = int(match.group(4).replace("_", ""), base)
        if width < 2:
            return None
        delta = rng.choice([1, -1])
        if value + delta < 0 or value + delta >= (1 << width):
            delta = -delta
        value += delta
        digits = {2: "b", 8: "o", 10: "d", 16: "x"}[base]
        body = format(value, digits)
        if base in (2, 16):
            body = body.zfill(len(match.group(4).replace("_", "")))
        return f"{match.group(1)}'{match.group(2)}{match.group(3)}{body}"
    if re.fullmatch(r"\d[\d_]*", text):
        value = int(text.replace("_", ""))
        delta = rng.choice([1, -1]) if value > 0 else 1
        return str(value + delta)
    return None


def replace(code, start, end, text):
    return code[:start] + text + code[end:]


def sites(code, tokens, info, rng):
    # List every (operator, new code) this line allows
    found = {name: [] for name in OPERATORS}
    in_cast = cast_ranges(tokens)
    nba = info.get("nba")

    # Invert an if condition
    if info["kind"] == "cond" and tokens and any(t[1] == "if" for t in tokens[:3]):
        opening = next(i for i, t in enumerate(tokens) if t[1] == "if") + 1
        if opening < len(tokens) and tokens[opening][1] == "(":
            closing = matching_close(tokens, opening)
            if closing is not None:
                inner = code[tokens[opening][3]:tokens[closing][2]]
                if inner.strip() != "!rst_n":
                    found["invert_if"].append(
                        replace(code, tokens[opening][3], tokens[closing][2], f"!({inner})"))

    for index, (kind, text, start, end) in enumerate(tokens):
        previous = tokens[index - 1] if index > 0 else None
        following = tokens[index + 1] if index + 1 < len(tokens) else None
        binary = is_operand_end(previous)

        # Drop a logical or bitwise negation
        if text in ("!", "~") and not binary and following is not None:
            if following[1] != "rst_n" and index not in in_cast:
                found["drop_not"].append(replace(code, start, end, ""))

        # Swap equality
        if text in ("==", "!="):
            found["swap_equality"].append(
                replace(code, start, end, "!=" if text == "==" else "=="))

        # Replace and by or
        if text == "&&" or (text == "&" and binary):
            found["and_to_or"].append(replace(code, start, end, "||" if text == "&&" else "|"))

        # Drop the right term of an or
        if (text == "||" or (text == "|" and binary)) and following is not None:
            stops = ("||",) if text == "||" else ("||", "|", "&&")
            stop = operand_end(tokens, index + 1, stops)
            if stop is not None or info["ends_statement"]:
                cut_end = tokens[stop][2] if stop is not None else len(code.rstrip())
                if stop is None and code.rstrip().endswith(";"):
                    cut_end = len(code.rstrip()) - 1
                rest = code[cut_end:].lstrip()
                gap = " " if rest and rest[0] not in ");,]}" else ""
                found["drop_or_term"].append(code[:start].rstrip() + gap + rest)

        # Swap a comparison with its inclusive form
        if text in ("<", "<=", ">", ">=") and binary and index != nba and index not in in_cast:
            swapped = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[text]
            found["swap_relational"].append(replace(code, start, end, swapped))

        # Move a constant or index by one
        if kind == "number" and index not in in_cast and not (following and following[1] == "'("):
            shifted = literal_shift(text, rng)
            if shifted is not None and shifted != text:
                found["off_by_one"].append(replace(code, start, end, shifted))

        # Swap add and subtract
        if text in ("+", "-") and binary and index not in in_cast:
            found["swap_add_sub"].append(replace(code, start, end, "-" if text == "+" else "+"))

    # Tie an enable to a constant
    value_span = info.get("value_span")
    if value_span and info["enable"]:
        value = code[value_span[0]:value_span[1]].strip()
        constants = ["1'b1", "1'b0"]
        if value in ("1'b1", "'1"):
            constants = ["1'b0"]
        elif value in ("1'b0", "'0"):
            constants = ["1'b1"]
        constant = rng.choice(constants)
        raw = code[value_span[0]:value_span[1]]
        leading = raw[:len(raw) - len(raw.lstrip())]
        found["stuck_enable"].append(
            replace(code, value_span[0], value_span[1], leading + constant))

    return {name: options for name, options in found.items() if options}


def lvalue_subject(tokens):
    # Read an lvalue at the start of the tokens; return its text end index and name
    position = 0
    if position < len(tokens) and tokens[position][0] == "name":
        position += 1
        while position < len(tokens):
            text = tokens[position][1]
            if text in ("[", "'{"):
                closing = matching_close(tokens, position)
                if closing is None:
                    return None
                position = closing + 1
            elif text == "." and position + 1 < len(tokens) and tokens[position + 1][0] == "name":
                position += 2
            else:
                break
        return position
    return None


def find_assignment(tokens):
    # Return (lvalue start, operator index) of the first assignment that starts a statement
    openers = ("(", "[", "{", "'{", "'(")
    starts = [0]
    stack = []
    for index, token in enumerate(tokens):
        text = token[1]
        if text in openers:
            stack.append(index)
        elif text in CLOSERS and stack:
            opening = stack.pop()
            if not stack and opening > 0 and tokens[opening - 1][1] in ("if", "for"):
                starts.append(index + 1)
        elif not stack and text in (":", "else", "begin", ";"):
            starts.append(index + 1)
    for first in starts:
        if first < len(tokens) and tokens[first][1] == "assign":
            first += 1
        length = lvalue_subject(tokens[first:])
        if length and first + length < len(tokens) and \
                tokens[first + length][1] in ("<=", "=", "+=", "-=", "|=", "&="):
            return first, first + length
    return None


def scan_file(path):
    # Classify every logic line of one file and list its mutations
    lines = path.read_text().splitlines()
    in_block = False
    header = False
    instance_parameters = 0
    subject = ""
    kind = "data"
    previous_code = ";"
    enum_names = set()
    function = "return"
    candidates = []

    for number, text in enumerate(lines, start=1):
        code, in_block = strip_comment(text, in_block)
        stripped = code.strip()
        if not stripped:
            continue
        tokens = tokenize(code)
        continuation = not re.search(r"(;|\bbegin(\s*:\s*\w+)?|\bend|\bendcase|:|\)|else)$",
                                     previous_code)
        previous_code = stripped

        # Skip the module header and instance parameter lists
        if re.match(r"^module\b", stripped):
            header = True
        if header:
            if re.search(r"\);\s*$", stripped):
                header = False
            continue
        if instance_parameters:
            instance_parameters += stripped.count("(") - stripped.count(")")
            continue
        if re.search(r"#\($", stripped) and not stripped.startswith("."):
            instance_parameters = 1
            continue

        # Remember the function whose result a return line gives
        declared = re.match(r"^function\b.*?(\w+)\s*\(", stripped)
        if declared:
            function = declared.group(1)

        # Remember enum typed signals, which hold FSM states
        declaration = re.match(r"^(\w+_e|\w*state\w*_t)\s+(\w+)", stripped)
        if declaration:
            enum_names.add(declaration.group(2))
        if tokens is None or DECLARATION.match(stripped) or \
                re.search(r"\$(error|fatal|warning|display)", stripped):
            continue
        if re.match(r"^\w+(::\w+)?\s+(\[[^\]]*\]\s*)*\w+\s*(\[[^\]]*\]\s*)*[;,=]", stripped) and \
                tokens[0][1] not in KEYWORDS:
            continue
        if re.search(r"begin\s*:\s*g_\w+\s*$", stripped) and \
                re.match(r"^(end\s+)?(else\s+)?if\b", stripped):
            continue
        if re.match(r"^\)\s*\w+\s*\($", stripped):
            continue

        # Skip parameter checks and constant expressions, which hold no signal
        if not any(t[0] == "name" and t[1][0].islower() and t[1] not in KEYWORDS and
                   not t[1].startswith("g_") for t in tokens):
            continue

        info = {"kind": None, "ends_statement": stripped.endswith(";"), "enable": False}
        names = [t[1] for t in tokens]

        # Find what the line assigns or tests
        assignment = find_assignment(tokens)
        if assignment is not None and tokens[assignment[1]][1] == "<=":
            info["nba"] = assignment[1]
        label = len(tokens) > 2 and tokens[0][0] == "name" and tokens[1][1] == ":" and \
            tokens[0][1] not in KEYWORDS
        if re.match(r"^(end\s+)?(else\s+)?if\s*\(", stripped) or \
                re.match(r"^(unique\s+|priority\s+)?case[zx]?\s*\(", stripped):
            kind, subject = "cond", "condition"
        elif stripped.startswith("."):
            port = re.match(r"^\.(\w+)\s*\((.*)\)\s*,?$", stripped)
            if port is None:
                continue
            kind, subject = "port", port.group(1)
            opening = names.index("(")
            closing = matching_close(tokens, opening)
            if closing is not None:
                info["value_span"] = (tokens[opening][3], tokens[closing][2])
        elif assignment is not None:
            first, operator = assignment
            kind, subject = "assign", code[tokens[first][2]:tokens[operator - 1][3]]
            if stripped.endswith(";") and names.count(";") == 1 and names[operator] in ("<=", "="):
                info["value_span"] = (tokens[operator][3], len(code.rstrip()) - 1)
        elif names[:1] == ["return"]:
            kind, subject = "assign", function
        elif label:
            kind, subject = "field", names[0]
        elif not continuation:
            continue

        if kind == "cond":
            is_control, info["enable"] = True, False
        else:
            is_control, info["enable"] = classify(subject, enum_names)
        info["kind"] = kind
        rng = random.Random(f"{path.name}:{number}")
        options = sites(code, tokens, info, rng)
        if options:
            candidates.append({
                "file": path.relative_to(ROOT).as_posix(),
                "line": number,
                "kind": "control" if is_control else "data",
                "text": text,
                "code": code,
                "options": options,
            })
    return candidates


def unit_of(file_name, units):
    # Choose the test folder of a file: same name, else the only testbench list naming it
    stem = Path(file_name).stem[len("rcz_"):]
    if stem in units:
        return stem
    listing = [unit for unit, files in units.items() if Path(file_name).name in files]
    prefixed = [unit for unit in listing if stem.startswith(unit.split("_")[0])]
    if len(listing) == 1:
        return listing[0]
    if len(prefixed) == 1:
        return prefixed[0]
    return listing[0] if listing else ""


def read_units():
    units = {}
    for folder in sorted((ROOT / "dv" / "unit").iterdir()):
        listing = folder / "tb.f"
        if listing.exists():
            entries = listing.read_text().splitlines()
            units[folder.name] = {Path(line.strip()).name for line in entries
                                  if line.strip().endswith(".sv") and not line.startswith("-F")}
    return units


def first_seed(unit):
    settings = ROOT / "dv" / "unit" / unit / "test.mk"
    if settings.exists():
        match = re.search(r"^SEEDS\s*:?=\s*(\S+)", settings.read_text(), re.MULTILINE)
        if match:
            return match.group(1)
    return "1"


def random_source(seed, path):
    # Expand the seed into a fixed byte stream for shuf
    with open(path, "wb") as stream:
        for counter in range(4096):
            stream.write(hashlib.sha256(f"{seed}:{counter}".encode()).digest())


def main():
    parser = argparse.ArgumentParser(description="Draw mutant lines and write the table")
    parser.add_argument("--seed", default="rochlitz-mutants-1")
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--data", type=int, default=15)
    parser.add_argument("--work", default=str(ROOT / "build" / "mutants" / "draw"))
    parser.add_argument("--table", default=str(TABLE))
    arguments = parser.parse_args()

    work = Path(arguments.work)
    work.mkdir(parents=True, exist_ok=True)
    table = Path(arguments.table)

    # Keep the rows already drawn; a later draw only adds rows
    rows = []
    if table.exists():
        with open(table, newline="") as stream:
            rows = list(csv.DictReader(stream))
    used = {(row["file"], row["old"]) for row in rows}
    active = [row for row in rows if not row["removed"]]

    # List candidate lines per class
    files = sorted(path for path in (ROOT / "rtl").glob("rcz_*.sv")
                   if not EXCLUDED.search(path.name))
    print(f"draw: scanning {len(files)} files")
    candidates = {}
    for path in files:
        for candidate in scan_file(path):
            key = f"{candidate['file']}:{candidate['line']}"
            if (candidate["file"], candidate["text"].strip()) not in used:
                candidates[key] = candidate
    for kind in ("control", "data"):
        keys = sorted((key for key, value in candidates.items() if value["kind"] == kind),
                      key=lambda key: (key.rsplit(":", 1)[0], int(key.rsplit(":", 1)[1])))
        (work / f"{kind}.txt").write_text("".join(f"{key}\n" for key in keys))
        print(f"draw: {len(keys)} {kind} lines")

    # Draw each class once with shuf from the seeded stream
    random_source(arguments.seed, work / "random.bin")
    units = read_units()
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    for kind in ("control", "data"):
        wanted = getattr(arguments, kind) - sum(1 for row in active if row["kind"] == kind)
        if wanted <= 0:
            continue
        command = ["shuf", "-n", str(wanted), f"--random-source={work / 'random.bin'}",
                   str(work / f"{kind}.txt")]
        print("draw: " + " ".join(command))
        drawn = subprocess.run(command, check=True, capture_output=True, text=True).stdout.split()
        for key in drawn:
            candidate = candidates[key]
            rng = random.Random(f"{arguments.seed}:{key}")
            operator = rng.choice(sorted(candidate["options"]))
            new_code = rng.choice(candidate["options"][operator])
            indent = len(candidate["text"]) - len(candidate["text"].lstrip())
            comment = candidate["text"][len(candidate["code"].rstrip()):]
            unit = unit_of(candidate["file"], units)
            rows.append({
                "id": f"M{next_id:02d}",
                "file": candidate["file"],
                "line": candidate["line"],
                "kind": kind,
                "operator": operator,
                "old": candidate["text"].strip(),
                "new": (" " * indent + new_code.strip() + comment.rstrip()).strip(),
                "test": f"dv/unit/{unit}" if unit else "",
                "params": "default",
                "seed": first_seed(unit) if unit else "",
                "waived": "",
                "removed": "",
            })
            next_id += 1

    with open(table, "w", newline="") as stream:
        writer = csv.DictWriter(stream, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"draw: {len(rows)} rows in {table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
