#!/usr/bin/env bash
# Draw one-line RTL faults into the mutant table
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
table=${MUTANT_TABLE:-$root/dv/mutants/mutants.tsv}
count=30
seed=cretonne-tam

while getopts "n:s:r:" option; do
  case $option in
    n) count=$OPTARG ;;
    s) seed=$OPTARG ;;
    r) export CHANGED_SINCE=$OPTARG ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))
[ $# -gt 0 ] || {
  echo "usage: $0 [-n COUNT] [-s SEED] [-r REVISION] FILE=TB_NAME ..." >&2
  echo "  FILE is relative to the repository root, and -r draws only lines changed since REVISION" >&2
  exit 2
}

# List candidate lines as file, line number, class, text
read -r -d '' list_lines <<'PY' || true
import os, re, subprocess, sys


def changed_lines(path):
    # Take the new-side line ranges of every hunk since the given revision
    diff = subprocess.run(['git', 'diff', '-U0', os.environ['CHANGED_SINCE'], '--', path],
                          capture_output=True, text=True, check=True).stdout
    lines = set()
    for match in re.finditer(r'^@@ -\S+ \+(\d+)(?:,(\d+))? @@', diff, re.M):
        start, length = int(match.group(1)), int(match.group(2) or 1)
        lines.update(range(start, start + length))
    return lines


CONTROL = {'valid', 'ready', 'en', 'enable', 'state', 'count', 'cnt', 'credit', 'credits', 'ptr',
           'busy', 'full', 'empty', 'stall', 'req', 'ack', 'done', 'flag', 'up', 'down', 'open',
           'start', 'stop', 'last', 'sop', 'eop', 'seen', 'taken', 'wait', 'timer', 'abort',
           'flush', 'hunt', 'sel', 'select', 'grant', 'push', 'pop', 'leave', 'send', 'pending',
           'issue', 'hit', 'ok', 'sync', 'synced', 'load', 'take', 'shift', 'clear', 'set', 'go',
           'first', 'active', 'armed', 'run', 'fire', 'pulse', 'skip', 'drop', 'commit', 'slot'}
DECL = re.compile(r'^(logic|wire|reg|bit|int|integer|input|output|inout|localparam|parameter|'
                  r'typedef|genvar|import|module|endmodule|function|endfunction|task|endtask|'
                  r'package|endpackage|for|initial|final|`)\b')
ASSIGN = re.compile(r"^(assign\s+)?[A-Za-z_][\w.\[\]:+\-*' {},]*?\s*(<=|=)(?!=)")
CONDITION = re.compile(r'^(end\s+)?(else\s+)?(if|case|unique\s+case|priority\s+case)\s*\(')

for arg in sys.argv[1:]:
    path, test = arg.split('=', 1)
    wanted = changed_lines(path) if os.environ.get('CHANGED_SINCE') else None
    in_macro = 0
    in_header = False
    with open(path) as source:
        for number, raw in enumerate(source, 1):
            text = raw.split('//', 1)[0].strip()
            if in_macro:
                in_macro += text.count('(') - text.count(')')
                continue
            if text.startswith('`CTM_') or re.match(r'^\w+\s*:\s*(assert|assume|cover)\b', text):
                in_macro = max(text.count('(') - text.count(')'), 0)
                continue
            if re.match(r'^module\b', text):
                in_header = not text.endswith(');')
                continue
            if in_header:
                in_header = not text.endswith(');')
                continue
            if not text or '\t' in raw or DECL.match(text) or '$' in text:
                continue
            if re.match(r'^if\s*\(\s*!\s*\w*rst_n\w*\s*\)', text):
                continue
            if wanted is not None and number not in wanted:
                continue
            condition = bool(CONDITION.match(text))
            assignment = bool(ASSIGN.match(text)) and text.endswith(';')
            if not (condition or assignment):
                continue
            body = re.sub(r'^assign\s+', '', text)
            target, _, value = body.partition('<=' if re.match(r'^[^=]*<=', body) else '=')
            parts = set(re.split(r'[^a-z0-9]+', target.lower()))
            base = re.sub(r'_[dq]$', '', target.strip().split('[')[0])
            boolean = bool(re.search(r"&&|\|\||[=!]=|[<>]|^\s*!|^\s*1'b[01]\s*;", value))
            counter = bool(base) and base in value and bool(re.search(r'[-+]', value))
            control = condition or '?' in value or boolean or counter or bool(parts & CONTROL)
            print('\t'.join([path, str(number), 'control' if control else 'data', test, text]))
PY

# Pick each drawn line's fault and append the rows
read -r -d '' pick_rows <<'PY' || true
import os, re, sys

table, count = sys.argv[1], int(sys.argv[2])


def swap(pattern, replacement):
    def apply(text):
        # Skip operators inside a slice, where a wider range only truncates on assignment
        for match in re.finditer(pattern, text):
            before = text[:match.start()]
            if before.count('[') > before.count(']'):
                continue
            return text[:match.start()] + replacement + text[match.end():]
        return None
    return apply


def rhs_start(text):
    match = re.match(r"^(assign\s+)?[A-Za-z_][\w.\[\]:+\-*' {},]*?\s*(<=|=)(?!=)", text)
    if match and not re.match(r'^(end\s+)?(else\s+)?if\b', text):
        return match.end()
    return 0


def in_rhs(pattern, replacement):
    def apply(text):
        start = rhs_start(text)
        result = swap(pattern, replacement)(text[start:])
        return None if result is None else text[:start] + result
    return apply


def off_by_one(text):
    start = rhs_start(text)
    for match in re.finditer(r"(\d+'d)?\b(\d+)\b(?!')", text[start:]):
        before = text[:start + match.start()]
        if re.search(r"['\w]$", before):
            continue
        # A wider slice only truncates on assignment, so leave indices alone
        if before.count('[') > before.count(']'):
            continue
        value = str(int(match.group(2)) + 1)
        return (text[:start + match.start(2)] + value + text[start + match.end(2):])
    return None


def invert_condition(text):
    match = re.match(r'^((end\s+)?(else\s+)?if\s*)\((.*)\)(\s*begin)?$', text)
    if not match:
        return None
    inner = match.group(4)
    depth = 0
    for char in inner:
        depth += {'(': 1, ')': -1}.get(char, 0)
        if depth < 0:
            return None
    if depth:
        return None
    return match.group(1) + '(!(' + inner + '))' + (match.group(5) or '')


def drop_term(text):
    match = re.search(r'\s*&&\s*', text)
    if not match:
        return None
    depth = 0
    for position in range(match.end(), len(text)):
        char = text[position]
        if char == '(':
            depth += 1
        elif char == ')':
            depth -= 1
            if depth < 0:
                return text[:match.start()] + text[position:]
        elif depth == 0 and char in ';,':
            return text[:match.start()] + text[position:]
        elif depth == 0 and (text.startswith('&&', position) or text.startswith('||', position)
                             or char in '?:'):
            return text[:match.start()] + ' ' + text[position:].lstrip()
    return None


OPERATORS = [
    in_rhs(r'(?<![=!<>])==(?!=)', '!='),
    in_rhs(r'!=(?!=)', '=='),
    in_rhs(r'(?<![<=>])<(?![<=])', '<='),
    in_rhs(r'(?<![<=>])<=', '<'),
    in_rhs(r'(?<![->=])>(?![>=])', '>='),
    in_rhs(r'(?<![>=])>=', '>'),
    swap(r'&&', '||'),
    swap(r'\|\|', '&&'),
    in_rhs(r"(?<=[\w)\]])\s*\+\s*(?=[\w(])", ' - '),
    in_rhs(r"(?<=[\w)\]])\s*-\s*(?=[\w(])", ' + '),
    swap(r"1'b0", "1'b1"),
    swap(r"1'b1", "1'b0"),
    off_by_one,
    invert_condition,
    drop_term,
]

# Continue numbering and skip lines already in the table
used = set()
last_id = 0
if os.path.exists(table):
    for row in open(table):
        if row.startswith('#') or not row.strip():
            continue
        fields = row.rstrip('\n').split('\t')
        last_id = max(last_id, int(fields[0].lstrip('M')))
        used.add((fields[1], fields[2]))

quota = {'control': count // 2, 'data': count - count // 2}
drawn = {'control': [], 'data': [], 'spare': []}
for row in sys.stdin:
    path, number, kind, test, text = row.rstrip('\n').split('\t', 4)
    if (path, number) in used:
        continue
    used.add((path, number))
    faults = [result for result in (operator(text) for operator in OPERATORS)
              if result is not None and result != text]
    if not faults:
        continue
    entry = (path, number, kind, test, text, faults)
    if len(drawn[kind]) < quota[kind]:
        drawn[kind].append(entry)
    else:
        drawn['spare'].append(entry)

# Fill a short class from the other one
chosen = drawn['control'] + drawn['data']
if len(chosen) < count:
    shortfall = count - len(chosen)
    print(f'only {len(drawn["control"])} control and {len(drawn["data"])} data lines, '
          f'adding {min(shortfall, len(drawn["spare"]))} of the other class', file=sys.stderr)
    chosen += drawn['spare'][:shortfall]

new_table = not os.path.exists(table)
with open(table, 'a') as out:
    if new_table:
        out.write('# Deliberate one-line test bugs for the mutant flow. scripts/run_mutants.sh applies\n'
                  '# each row to a copy under build/mutants, never to the RTL in rtl/. Rows are only\n'
                  '# appended, and a row leaves only when it does not build or its line is gone.\n'
                  '# id\tfile\tline\told\tnew\tclass\ttest\n')
    for path, number, kind, test, text, faults in chosen:
        last_id += 1
        new = faults[last_id % len(faults)]
        out.write('\t'.join([f'M{last_id:03d}', path, number, text, new, kind, test]) + '\n')
        print(f'M{last_id:03d} {kind:7} {path}:{number}\n  - {text}\n  + {new}')
print(f'{len(chosen)} rows appended to {os.path.relpath(table)}')
PY

# Draw the lines once, repeatably
cd "$root"
mkdir -p "$(dirname "$table")"
python3 -c "$list_lines" "$@" |
  shuf --random-source=<(yes "$seed") |
  python3 -c "$pick_rows" "$table" "$count"
