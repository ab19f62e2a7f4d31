#!/usr/bin/env python3
import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
OPERATORS = os.path.join(HERE, 'operators.txt')
PER_CLASS = 15
COLUMNS = ['id', 'unit', 'file', 'line', 'class', 'old', 'new', 'test', 'status', 'waiver']
DEAD = ('no-build', 'line gone')

# each block draws its own rows from its own folder into its own table
BLOCKS = {
    'sar_ufd': {
        'table': os.path.join(HERE, 'table.tsv'),
        'seed': 'sarissa-ufd mutants',
        'prefix': 'm',
        'folder': 'rtl/',
        'tests': {
            'sar_ingest': 'unit-stream',
            'sar_seq': 'unit-stream',
            'sar_csr': 'unit-csr',
            'sar_graph': 'unit-graph',
            'sar_grow': 'unit-grow',
            'sar_uf': 'unit-uf',
            'sar_peel': 'unit-peel',
            'sar_commit': 'unit-peel',
        },
    },
    'sar_rfs': {
        'table': os.path.join(HERE, 'rfs_table.tsv'),
        'seed': 'sarissa-rfs mutants',
        'prefix': 'r',
        'folder': 'rtl/rfs/',
        'tests': {unit: 'rfs-mutant-test' for unit in (
            'sar_rfs_disc', 'sar_rfs_result', 'sar_rfs_round', 'sar_rfs_frame', 'sar_rfs_core',
            'sar_rfs_event', 'sar_rfs_csr')},
    },
    'sar_bpd': {
        'table': os.path.join(HERE, 'bpd_table.tsv'),
        'seed': 'sarissa-bpd mutants',
        'prefix': 'b',
        'folder': 'rtl/bpd/',
        'tests': {unit: 'bpd-mutant-test' for unit in (
            'sar_bpd_ingest', 'sar_bpd_seq', 'sar_bpd_check', 'sar_bpd_var', 'sar_bpd_commit',
            'sar_bpd_csr')},
    },
}

HEADER = """\
# Deliberate test bugs. Each row is a one-line fault that dv/mutants/run.py applies to a copy
# of the tree under build/mutants, never to the product RTL.
# A row is removed only when it does not build or its line is gone, and later draws only add rows.
"""

SKIP = re.compile(r'^\s*(module|endmodule|import|input|output|inout|parameter|localparam|typedef|'
                  r'genvar|function|endfunction|task|endtask|for|always\w*|initial|final|logic|'
                  r'wire|reg|bit|int|integer|generate|endgenerate|`\w+)\b')
CHECKS = re.compile(r'\b(assert|assume|cover)\b|\$(display|error|fatal|warning|info|finish)\b')
CONDITION = re.compile(r'\b(if|case[zx]?|while)\b|'
                       r'^\s*(default|[\w\']+(\s*,\s*[\w\']+)*)\s*:(?!:).*(;|\bbegin\b.*)$')
TARGET = re.compile(r'^\s*(?:assign\s+)?\.?([\w.]+)(?:\[[^\]]*\])*\s*(?:<=|=(?!=)|\()')
CONTROL_WORDS = set('''state st fsm valid vld ready rdy en ena enable we phase busy idle done start
    stall req ack grant gnt go abort flush clear clr fire sel mode run active pending hold stop halt
    kick freeze frozen live wait retry push pop full empty'''.split())


def escape(text):
    return text.replace('\\', '\\\\').replace('\t', '\\t')


def unescape(text):
    return re.sub(r'\\(.)', lambda m: '\t' if m.group(1) == 't' else m.group(1), text)


def read_table(path):
    rows, comments = [], []
    if not os.path.exists(path):
        return rows, comments
    with open(path) as table:
        lines = [line.rstrip('\n') for line in table]
    body = [line for line in lines if not line.startswith('#')]
    comments = [line for line in lines if line.startswith('#')]
    if body and body[0].split('\t') != COLUMNS:
        sys.exit(f'{path}: header is not {" ".join(COLUMNS)}')
    for number, line in enumerate(body[1:], 2):
        fields = line.split('\t')
        if len(fields) != len(COLUMNS):
            sys.exit(f'{path}: row {number} has {len(fields)} fields')
        row = dict(zip(COLUMNS, fields))
        row['old'], row['new'], row['waiver'] = (unescape(row[k]) for k in ('old', 'new', 'waiver'))
        rows.append(row)
    return rows, comments


def read_operators():
    operators = []
    with open(OPERATORS) as listing:
        for line in listing:
            line = line.rstrip('\n')
            if not line or line.startswith('#'):
                continue
            name, pattern, replacement = line.split('\t')
            operators.append((name, re.compile(pattern), replacement))
    return operators


def mutate(code, operator):
    name, pattern, replacement = operator
    new = pattern.sub(replacement, code, count=1)
    return new if re.sub(r'\s', '', new) != re.sub(r'\s', '', code) else None


def random_source(key, size):
    source = tempfile.NamedTemporaryFile(prefix='mutants-', suffix='.bin')
    for block in range(size // 32):
        source.write(hashlib.sha256(f'{key}/{block}'.encode()).digest())
    source.flush()
    return source


def shuffled(items, key):
    with random_source(key, 1 << 20) as source:
        result = subprocess.run(['shuf', '--random-source', source.name], input=''.join(
            f'{item}\n' for item in items), capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def git(*args):
    return subprocess.run(['git', '-C', ROOT, *args], capture_output=True, text=True,
                          check=True).stdout


def unit_of(path, tests):
    name = os.path.basename(path)
    if not name.endswith('.sv') or name.endswith(('_pkg.sv', '_if.sv')):
        return None
    # the longest unit name wins, so that a unit's parts are not taken for a shorter unit's
    for unit in sorted(tests, key=len, reverse=True):
        if name == f'{unit}.sv' or name.startswith(f'{unit}_'):
            return unit
    return None


def code_lines(text):
    in_comment = in_header = False
    braces = 0
    for number, line in enumerate(text.split('\n'), 1):
        # lines that open or close a block comment are never drawn
        if in_comment or '/*' in line or '*/' in line:
            in_comment = (in_comment or '/*' in line) and '*/' not in line.split('/*')[-1]
            continue
        code = line.split('//', 1)[0].rstrip()
        if re.match(r'\s*module\b', code):
            in_header = True
        if in_header:
            in_header = not re.search(r'\)\s*;$|^\s*module\s+\w+\s*;$', code)
            continue
        if braces or re.match(r'\s*typedef\b', code):
            braces += code.count('{') - code.count('}')
            continue
        if code.strip() and not SKIP.match(code) and not CHECKS.search(code):
            yield number, line, code


def classify(code):
    if CONDITION.search(code):
        return 'control'
    target = TARGET.match(code)
    words = set(re.split(r'[._]', target.group(1).lower())) if target else set()
    return 'control' if words & CONTROL_WORDS else 'datapath'


def candidates(operators, block):
    tests = block['tests']
    paths = [path for path in git('ls-tree', '--name-only', 'HEAD', block['folder']).split()
             if unit_of(path, tests)]
    missing = sorted(set(tests) - {unit_of(path, tests) for path in paths})
    if missing:
        sys.exit(f'no RTL at HEAD for {" ".join(missing)}')
    found = {}
    for path in sorted(paths):
        for number, line, code in code_lines(git('show', f'HEAD:{path}')):
            if any(mutate(code, operator) for operator in operators):
                found[f'{path}:{number}'] = (unit_of(path, tests), path, number, line, code)
    return found


def main():
    parser = argparse.ArgumentParser(description='draw mutant lines into the table')
    parser.add_argument('--control', type=int, help='control lines to add')
    parser.add_argument('--datapath', type=int, help='datapath lines to add')
    parser.add_argument('--block', default='sar_ufd', choices=sorted(BLOCKS))
    args = parser.parse_args()
    block = BLOCKS[args.block]
    table_path = block['table']
    seed = block['seed']

    rows, comments = read_table(table_path)
    live = [row for row in rows if row['status'] not in DEAD]
    if args.control is None and args.datapath is None:
        need = {kind: PER_CLASS - sum(row['class'] == kind for row in live)
                for kind in ('control', 'datapath')}
    else:
        need = {'control': args.control or 0, 'datapath': args.datapath or 0}
    need = {key: max(value, 0) for key, value in need.items()}
    if not any(need.values()):
        print('mutants-draw: the table holds its rows, nothing drawn')
        return

    operators = read_operators()
    pool = candidates(operators, block)
    for row in rows:
        pool.pop(f'{row["file"]}:{row["line"]}', None)

    # ids run on past every earlier draw, so a removed row's id is never reused
    prefix = block['prefix']
    used = [int(m) for m in re.findall(rf'\b{prefix}(\d+)\b',
                                       ' '.join([row['id'] for row in rows] + comments))]
    first = max(used, default=0) + 1
    drawn = []
    for key in shuffled(sorted(pool), f'{seed}/{first}/lines'):
        unit, path, number, line, code = pool[key]
        kind = classify(code)
        if not need[kind]:
            continue
        mutant_id = f'{prefix}{first + len(drawn):02d}'
        order = shuffled([operator[0] for operator in operators], f'{seed}/{mutant_id}/operators')
        by_name = {operator[0]: operator for operator in operators}
        new_code = next(new for new in (mutate(code, by_name[name]) for name in order) if new)
        drawn.append([mutant_id, unit, path, str(number), kind, escape(line.strip()),
                      escape((new_code + line[len(code):]).strip()), block['tests'][unit], '', ''])
        need[kind] -= 1
        if not any(need.values()):
            break
    if any(need.values()):
        sys.exit(f'mutants-draw: too few candidate lines, {need} short')

    commit = git('rev-parse', '--short', 'HEAD').strip()
    exists = os.path.exists(table_path)
    with open(table_path, 'a' if exists else 'x') as table:
        if not exists:
            table.write(HEADER + '\t'.join(COLUMNS) + '\n')
        table.write(f'# draw {drawn[0][0]} to {drawn[-1][0]} from {commit}\n')
        for row in drawn:
            table.write('\t'.join(row) + '\n')
    print(f'mutants-draw: {len(drawn)} rows added to {os.path.relpath(table_path, ROOT)}')


if __name__ == '__main__':
    main()
