#!/usr/bin/env bash
# Draw one-line RTL faults and append them to the mutant table, from the repository root.
# usage: mutants_draw.sh [COUNT [control|datapath]]
set -euo pipefail
cd "$(dirname "$0")/../.."
count=${1:-30}
only=${2:-}
seed=${MUTANT_SEED:-lomami-fhe}
table=${MUTANT_TABLE:-dv/mutants.tsv}
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# A draw of one class replaces removed rows of that class and keeps the halves even.
case $only in
  "")
    kinds="control datapath"
    if [ $((count % 2)) -ne 0 ]; then
      echo "mutants_draw: COUNT must be even, half control and half datapath" >&2
      exit 2
    fi
    per=$((count / 2))
    ;;
  control | datapath)
    kinds=$only
    per=$count
    ;;
  *)
    echo "mutants_draw: the class is control or datapath" >&2
    exit 2
    ;;
esac
[ -f "$table" ] || { echo "mutants_draw: $table not found" >&2; exit 2; }
next=$(awk -F '\t' '!/^#/ && $1 ~ /^m[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 1 }' "$table")

# Same seed and same table give the same draw on every host.
stream() {
  openssl enc -aes-256-ctr -pbkdf2 -nosalt -pass pass:"$1" < /dev/zero 2> /dev/null
}

# CANDIDATE LINES
files=$(ls rtl/*/*.v)
python3 - "$table" $files > "$work/candidates" << 'EOF'
import os
import re
import sys

COMMON_TESTS = {
    "lmf_bfly_r2": "bfly",
    "lmf_bfly_r4": "bfly",
    "lmf_fifo": "fifo",
    "lmf_modadd": "modadd",
    "lmf_modsub": "modadd",
    "lmf_modmul_lane": "modmul",
    "lmf_ram_sp": "ram",
    "lmf_ram_1r1w": "ram",
    "lmf_res127": "res127",
    "lmf_res_check": "res127",
    "lmf_rr_arb": "rr_arb",
    "lmf_secded_enc": "secded",
    "lmf_secded_dec": "secded",
    "lmf_skid": "skid",
}

DECLARATION = re.compile(
    r"^\s*(module|endmodule|input|output|inout|wire|reg|integer|genvar|localparam|parameter"
    r"|function|endfunction|task|endtask|generate|endgenerate|for\b|always|initial|`)")
SCAFFOLD = re.compile(r"^\s*(end|begin|else|end\s+else|end\s+else\s+begin|default\s*:\s*(begin)?"
                      r"|\)\s*;|\)|\(|#\(|\)\s*\(|endcase|case[z]?\s*\(.*\))\s*$")
CONTROL = re.compile(
    r"state|valid|ready|credit|count|cnt|ptr|pointer|grant|req|busy|done|full|empty|kill|hazard"
    r"|stall|start|last|ack|abort|flush|wdog|watchdog|timeout|pending|issue|retire|enable|_en\b"
    r"|phase|owner|lock|idle|first|advance|step|push|pop|fire|hold|wait|stop|retry|error|fault"
    r"|flight|beats|index|err\b|err_|_err|[+-] \w*ONE\b",
    re.IGNORECASE)
STATEMENT = re.compile(r"^(\s*(?:assign\s+)?[\w\[\]\.:+\- ]+?\s*<?=\s*)(.+);$")
CONSTANT = re.compile(r"\b(\d+)'([bdh])([0-9a-fA-F_]+)\b")
INDEX = re.compile(r"(?<=[\w\]])\[([^\[\]:]+)\]")


def code_part(text):
    return text.split("//", 1)[0].rstrip()


def swap(code, first, second):
    where = [(code.find(first), first, second), (code.find(second), second, first)]
    where = [w for w in where if w[0] >= 0]
    if not where:
        return None
    position, old, new = min(where)
    return code[:position] + new + code[position + len(old):]


def condition(code):
    match = re.match(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*begin)?$", code)
    if not match:
        return None
    depth = 0
    for character in match.group(2):
        depth += {"(": 1, ")": -1}.get(character, 0)
        if depth < 0:
            return None
    return match if depth == 0 else None


def flip(match):
    width, base, digits = match.groups()
    digits = digits.replace("_", "")
    value = int(digits, {"b": 2, "d": 10, "h": 16}[base]) ^ 1
    text = {"b": format(value, "0%db" % len(digits)), "d": str(value), "h": format(value, "x")}[base]
    return f"{width}'{base}{text}"


# The fixed operator list, in the order a row number picks from.
def faults(code):
    found = []
    found.append(("equality", swap(code, " == ", " != ")))
    found.append(("logical", swap(code, " && ", " || ")))
    found.append(("arithmetic", swap(code, " + ", " - ")))
    relation = [(code.find(old), old, new) for old, new in
                ((" < ", " <= "), (" > ", " >= "), (" >= ", " > "))]
    relation = [r for r in relation if r[0] >= 0]
    if relation:
        position, old, new = min(relation)
        found.append(("relational", code[:position] + new + code[position + len(old):]))
    found.append(("bitwise", swap(code, " & ", " | ")))
    constant = CONSTANT.search(code)
    if constant:
        found.append(("constant", code[:constant.start()] + flip(constant) + code[constant.end():]))
    statement = STATEMENT.match(code)
    test = condition(code)
    if test:
        found.append(("inversion", test.group(1) + "(!(" + test.group(2) + "))" + (test.group(3) or "")))
    elif statement:
        found.append(("inversion", statement.group(1) + "~(" + statement.group(2) + ");"))
    index = INDEX.search(code)
    if index:
        inner = index.group(1).strip()
        shifted = str(int(inner) + 1) if inner.isdigit() else inner + " + 1"
        found.append(("index", code[:index.start()] + "[" + shifted + "]" + code[index.end():]))
    return [(name, new.strip()) for name, new in found if new and new.strip() != code.strip()]


def covering_test(name):
    unit = name.split("/")[1]
    test = COMMON_TESTS.get(os.path.basename(name)[:-2]) if unit == "common" else unit
    directory = f"dv/unit/{test}"
    if not test or not os.path.exists(f"{directory}/test.f") \
            or name not in open(f"{directory}/test.f").read().split():
        return None
    return directory


table, files = sys.argv[1], sys.argv[2:]
taken = set()
for row in open(table):
    if row.startswith("#") or not row.strip():
        continue
    fields = row.rstrip("\n").split("\t")
    taken.add((fields[1], fields[2]))
    taken.add((fields[1], fields[5]))

for name in files:
    in_block_comment = False
    conditional = 0
    for number, text in enumerate(open(name), start=1):
        text = text.rstrip("\n")
        stripped = text.strip()
        if in_block_comment:
            if "*/" in stripped:
                in_block_comment = False
            continue
        if stripped.startswith("/*"):
            in_block_comment = "*/" not in stripped
            continue
        # Code under `ifdef is checking support, not shipped function.
        if re.match(r"`(ifdef|ifndef)\b", stripped):
            conditional += 1
            continue
        if re.match(r"`endif\b", stripped):
            conditional -= 1
            continue
        code = code_part(text)
        # A row is known by its old text as well as its line, because lines move.
        if conditional or not code or "\t" in text or (name, str(number)) in taken \
                or (name, code.strip()) in taken:
            continue
        if DECLARATION.match(code) or SCAFFOLD.match(code) or "rst_n" in code:
            continue
        options = faults(code)
        test = covering_test(name)
        if not options or not test:
            continue
        control = CONTROL.search(code) or re.match(r"\s*(if|else\s+if|case|casez)\b", code)
        kind = "control" if control else "datapath"
        print("\t".join([kind, name, str(number), code.strip(), test] +
                        [operator + "\x1f" + new for operator, new in options]))
EOF

# DRAW
for kind in $kinds; do
  awk -F '\t' -v kind=$kind '$1 == kind' "$work/candidates" \
    | shuf --random-source=<(stream "$seed:$kind:$next") -n $per >> "$work/drawn"
done
if [ "$(wc -l < "$work/drawn")" -ne "$count" ]; then
  echo "mutants_draw: fewer than $per candidate lines of one kind" >&2
  exit 1
fi

# FAULTS
# Each candidate carries its faults in operator-list order, and the row number picks one of them.
awk -F '\t' -v OFS='\t' -v id=$next '{
  fault = $(6 + (id - 1) % (NF - 5))
  split(fault, part, "\x1f")
  printf "m%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t\n", id, $2, $3, $1, part[1], $4, part[2], $5
  id++
}' "$work/drawn" >> "$table"
last=$((next + count - 1))
echo "appended m$(printf %02d $next)$([ $last -gt $next ] && printf " to m%02d" $last) to $table"
