"""Draws one-line mutants for the units listed as ready and appends them to mutants.tsv.

Lines are drawn with shuf from a fixed random source, so a draw is repeatable.
A unit is drawn when it first appears in units.txt, and again only for rows
that left the table because their line is gone; rows in the table are never changed.
"""

import hashlib
import re
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
TABLE = HERE / "mutants.tsv"
READY = HERE / "units.txt"
RANDOM_DIR = ROOT / "build" / "mutants" / "random"
SEED = "gostyn-dfe mutants"
COLUMNS = ["id", "file", "line", "old", "new", "class", "test"]

# Control and datapath shares of each unit, 15 and 15 in all
SHARES = {
    "ec": (2, 1),
    "dfe": (1, 2),
    "rxfe": (2, 1),
    "tx": (1, 2),
    "ted": (2, 1),
    "tloop": (1, 2),
    "seq": (2, 1),
    "stream": (1, 2),
    "agc": (1, 1),
    "mon": (1, 1),
    "regs": (1, 1),
}

CONTROL_NAME = re.compile(
    r"(state|cnt|count|counter|timer|valid|vld|ready|rdy|ack|req|busy|done|pending|"
    r"ptr|pointer|enable|_en\b|_en_|flag|mode|idle|start|stop|gear|armed|lock)",
    re.IGNORECASE,
)
PROCEDURE_START = re.compile(r"^\s*(always_ff|always_comb|always_latch|always|function)\b")
DECLARATION = re.compile(
    r"^\s*(logic|wire|reg|bit|int|integer|localparam|parameter|typedef|input|output|inout|"
    r"genvar|module|endmodule|import|package|automatic|static|for|foreach|while|repeat|return|"
    r"default:|end|begin|else\s*$|else\s+begin)\b"
)
SKIP_WORDS = re.compile(
    r"\b(assert|assume|cover|property|sequence|disable|\$error|\$fatal|\$display|\$warning|"
    r"\$info|\$isunknown|\$past|\$rose|\$fell|\$stable)\b|\|->|\|=>|##"
)
CONDITION = re.compile(
    r"^\s*(?:[\w']+\s*:\s*)?(?:end\s+)?(?:else\s+)?(?:unique0?\s+|priority\s+)?(if|case[zx]?)\s*\("
)
ASSIGNMENT = re.compile(r"^\s*(assign\s+)?([A-Za-z_][\w.]*)\s*(\[[^=]*\])?\s*(<=|=)(?!=)")

TOKEN = re.compile(
    r"\d*'[sS]?[dDhHbBoO][0-9a-fA-F_xXzZ]+|'[01xXzZ]|\d+|[A-Za-z_$][\w$]*|"
    r">>>|<<<|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|->|\+:|-:|\+\+|--|\+=|-=|::|\S"
)

# Fixed operator list, in the order candidates are listed
SWAPS = {
    "==": "!=",
    "!=": "==",
    "<": "<=",
    ">": ">=",
    ">=": ">",
    "&&": "||",
    "||": "&&",
    "+": "-",
    "-": "+",
    "&": "|",
    "|": "&",
    ">>>": ">>",
}


def operand_end(token):
    return bool(re.match(r"[A-Za-z_\d')\]}]", token[-1] if token else ""))


def constant_variants(text):
    sized = re.fullmatch(r"(\d*)'([sS]?)([dDhHbB])([0-9a-fA-F_]+)", text)
    if sized:
        width, signed, base, digits = sized.groups()
        radix = {"d": 10, "h": 16, "b": 2}[base.lower()]
        value = int(digits.replace("_", ""), radix)
        new = value - 1 if value > 0 else value + 1
        body = {10: str(new), 16: format(new, "x"), 2: format(new, "b")}[radix]
        return f"{width}'{signed}{base}{body}"
    if re.fullmatch(r"\d+", text):
        value = int(text)
        return str(value - 1 if value > 0 else value + 1)
    return None


def mutations(code, start):
    """Yields (operator, mutated code) for every fault that the list allows after column start."""
    tokens = [(m.start(), m.group()) for m in TOKEN.finditer(code) if m.start() >= start]
    depth = 0
    for index, (column, token) in enumerate(tokens):
        previous = tokens[index - 1][1] if index > 0 else ""
        following = tokens[index + 1][1] if index + 1 < len(tokens) else ""
        if token == "[":
            closing = tokens[index + 2][1] if index + 2 < len(tokens) else ""
            if re.fullmatch(r"\d+", following) and closing == "]":
                spot = tokens[index + 1][0]
                value = int(following)
                new = str(value - 1 if value > 0 else value + 1)
                yield "bit index", code[:spot] + new + code[spot + len(following):]
            depth += 1
            continue
        if token == "]":
            depth = max(depth - 1, 0)
            continue
        if depth:
            continue
        end = column + len(token)
        if token in SWAPS:
            binary = operand_end(previous)
            if token in ("+", "-", "&", "|") and not binary:
                continue
            yield f"{token} to {SWAPS[token]}", code[:column] + SWAPS[token] + code[end:]
        elif token in ("~", "!") and following not in ("^", "&", "|", "="):
            yield f"{token} dropped", code[:column] + code[end:]
        elif re.match(r"\d|'[sS]?[dDhHbB]", token):
            if following == "{" or following.startswith("'"):
                continue
            new = constant_variants(token)
            if new is not None:
                yield "constant off by one", code[:column] + new + code[end:]


def classify(path):
    """Returns candidate lines of one file as (line number, class, text, [(operator, new)])."""
    lines = path.read_text().splitlines()
    candidates = []
    skip_depth = 0
    condition_depth = 0
    in_procedure = False
    in_function = False
    procedure_depth = 0
    opened = False
    in_comment = False
    for number, raw in enumerate(lines, start=1):
        code = raw
        if in_comment:
            if "*/" not in code:
                continue
            code = code.split("*/", 1)[1]
            in_comment = False
        if "/*" in code:
            head, tail = code.split("/*", 1)
            in_comment = "*/" not in tail
            code = head
        code = code.split("//", 1)[0].rstrip()
        stripped = code.strip()

        # Preprocessor regions kept out of synthesis are not design logic
        directive = re.match(r"`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", stripped)
        if directive:
            word, name = directive.groups()
            if word in ("ifdef", "ifndef"):
                condition_depth += 1
                if skip_depth == 0 and word == "ifndef" and name == "SYNTHESIS":
                    skip_depth = condition_depth
            elif word == "endif":
                if skip_depth == condition_depth:
                    skip_depth = 0
                condition_depth -= 1
            continue
        if skip_depth or not stripped or stripped.startswith("`"):
            continue

        starts_procedure = bool(PROCEDURE_START.match(code))
        if starts_procedure:
            in_procedure = True
            in_function = stripped.startswith("function")
            procedure_depth = 0
            opened = False
        if in_function:
            if "endfunction" in code:
                in_function = False
                in_procedure = False
                continue
            if starts_procedure:
                continue
        words = re.findall(r"\b(begin|end|case[zx]?|endcase|endfunction)\b", code)
        for word in words:
            if word in ("begin", "case", "casez", "casex"):
                procedure_depth += 1
                opened = True
            elif word in ("end", "endcase"):
                procedure_depth -= 1
        if starts_procedure:
            closes = opened and procedure_depth <= 0
            closes = closes or (not opened and stripped.endswith(";"))
            if closes:
                in_procedure = False
            continue
        was_procedure = in_procedure
        if in_procedure and not in_function:
            if (opened and procedure_depth <= 0) or "endfunction" in words:
                in_procedure = False
            elif not opened and stripped.endswith(";"):
                in_procedure = False

        if SKIP_WORDS.search(code) or DECLARATION.match(code) and not CONDITION.match(code):
            continue
        condition = CONDITION.match(code)
        assignment = ASSIGNMENT.match(code)
        if condition and re.search(r"rst|reset", code):
            continue
        if condition and was_procedure:
            kind = "control"
            start = condition.end() - 1
        elif assignment and (was_procedure or assignment.group(1)):
            kind = "control" if (was_procedure or assignment.group(1)) and CONTROL_NAME.search(
                assignment.group(2)) else "data"
            start = assignment.end()
        else:
            continue
        options = list(mutations(code, start))
        if options:
            indent = len(raw) - len(raw.lstrip())
            tail = raw[len(code):]
            found = [(op, (new + tail).strip()) for op, new in options]
            candidates.append((number, kind, raw[indent:].strip(), found))
    return candidates


def random_source(label):
    RANDOM_DIR.mkdir(parents=True, exist_ok=True)
    name = hashlib.sha256(f"{SEED}/{label}".encode()).hexdigest()[:16]
    path = RANDOM_DIR / name
    if not path.exists():
        stream = bytearray()
        counter = 0
        while len(stream) < 1 << 16:
            stream += hashlib.sha256(f"{SEED}/{label}/{counter}".encode()).digest()
            counter += 1
        path.write_bytes(bytes(stream))
    return path


def shuf(items, count, label):
    if not items or count <= 0:
        return []
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={random_source(label)}"],
        input="\n".join(items) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.splitlines()


def read_table():
    if not TABLE.exists():
        return []
    rows = []
    for line in TABLE.read_text().splitlines()[1:]:
        if line.strip():
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def read_ready():
    ready = []
    for line in READY.read_text().splitlines():
        line = line.split("#", 1)[0].split()
        if not line:
            continue
        if len(line) != 2 or line[0] not in SHARES:
            sys.exit(f"units.txt: expected '<unit> <test>' with a known unit, got {' '.join(line)}")
        ready.append((line[0], line[1]))
    return ready


def main():
    rows = read_table()
    taken = {f"{row['file']}:{row['line']}" for row in rows}
    held = {}
    for row in rows:
        key = (Path(row["file"]).parts[1], row["class"])
        held[key] = held.get(key, 0) + 1
    next_id = 1 + max((int(row["id"].lstrip("m")) for row in rows), default=0)
    added = []
    for unit, test in read_ready():
        control_share, data_share = SHARES[unit]
        # A unit is drawn once, and again only for rows that left the table
        control_share -= held.get((unit, "control"), 0)
        data_share -= held.get((unit, "data"), 0)
        if control_share <= 0 and data_share <= 0:
            continue
        control_share, data_share = max(control_share, 0), max(data_share, 0)
        round_label = "" if not any(key[0] == unit for key in held) else f"/again{len(rows)}"
        files = sorted((ROOT / "rtl" / unit).glob("*.sv"))
        pool = {"control": {}, "data": {}}
        for path in files:
            relative = path.relative_to(ROOT).as_posix()
            for number, kind, text, options in classify(path):
                if f"{relative}:{number}" not in taken:
                    pool[kind][f"{relative}:{number}"] = (text, options)
        picks = {
            "control": shuf(sorted(pool["control"]), control_share, f"{unit}/control{round_label}"),
            "data": shuf(sorted(pool["data"]), data_share, f"{unit}/data{round_label}"),
        }
        # A class with too few lines lends its share to the other
        for kind, other in (("control", "data"), ("data", "control")):
            missing = (control_share if kind == "control" else data_share) - len(picks[kind])
            if missing > 0:
                spare = sorted(set(pool[other]) - set(picks[other]))
                extra = shuf(spare, missing, f"{unit}/{other}/extra")
                picks[other] += extra
                print(f"{unit}: {missing} {kind} lines short, drawn as {other}", file=sys.stderr)
        for kind in ("control", "data"):
            for key in picks[kind]:
                text, options = pool[kind][key]
                labels = [f"{index}" for index in range(len(options))]
                choice = int(shuf(labels, 1, f"{unit}/{key}/operator")[0])
                operator, new = options[choice]
                relative, number = key.rsplit(":", 1)
                row = {
                    "id": f"m{next_id:02d}",
                    "file": relative,
                    "line": number,
                    "old": text,
                    "new": new,
                    "class": kind,
                    "test": test,
                }
                next_id += 1
                added.append(row)
                print(f"{row['id']} {relative}:{number} {kind} ({operator}): {new}")
        if not files:
            print(f"{unit}: no RTL files under rtl/{unit}", file=sys.stderr)
    if not added:
        print("no unit newly ready; the table is unchanged")
        return 0
    with TABLE.open("a" if TABLE.exists() else "w") as handle:
        if handle.tell() == 0:
            handle.write("\t".join(COLUMNS) + "\n")
        for row in added:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
