#!/usr/bin/env python3
import argparse
import concurrent.futures
import glob
import os
import re
import shutil
import signal
import subprocess
import sys

from draw import BLOCKS, COLUMNS, ROOT, escape, read_table

BUILD = os.path.join(ROOT, 'build', 'mutants')
MAX_WAIVERS = 2

# compiler diagnostics take the form file:line: error: text
BUILD_ERROR = re.compile(r'^\S+:\d+: error:', re.M)
# a harness build log holds the elaboration errors of the simulator
BUILD_LOG_ERROR = re.compile(r'^%Error', re.M)
# the harnesses' lines for a case stopped on wall-clock time or by a signal
WALL_TIMEOUT = re.compile(r'no result after \d+ s|ended by signal')


def copy_tree(destination):
    shutil.rmtree(destination, ignore_errors=True)
    files = subprocess.run(['git', '-C', ROOT, 'ls-files', '-z'], capture_output=True, check=True,
                           text=True).stdout.split('\0')
    for path in filter(None, files):
        source = os.path.join(ROOT, path)
        if not os.path.lexists(source):
            continue
        os.makedirs(os.path.dirname(os.path.join(destination, path)), exist_ok=True)
        shutil.copy2(source, os.path.join(destination, path), follow_symlinks=False)


def run_test(tree, test, limit):
    env = {key: value for key, value in os.environ.items()
           if key not in ('MAKEFLAGS', 'MFLAGS', 'MAKELEVEL')}
    with open(tree + '.log', 'w') as log:
        # the make timeout stays above ours, so that every time-out is seen here
        process = subprocess.Popen(['make', '-C', tree, test, f'SIM_TIMEOUT={limit + 60}'],
                                   stdout=log, stderr=subprocess.STDOUT, env=env,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return 'timeout', f'no result after {limit} s'
    if code == 0:
        return 'passed', ''
    logs = []
    for path in sorted(glob.glob(os.path.join(tree, 'build', '**', '*.log'), recursive=True)):
        with open(path, errors='replace') as log:
            logs.append((path, log.read()))
    for path, text in logs:
        match = BUILD_ERROR.search(text)
        if not match and os.path.basename(path) == 'build.log':
            match = BUILD_LOG_ERROR.search(text)
        if match:
            return 'no-build', text[match.start():].split('\n', 1)[0]
    # a case that a harness ended on wall-clock time is no kill, unlike its cycle watchdog
    timeouts = []
    for _, text in logs:
        for match in re.finditer(r'^.*\b(error|fatal|fail)\b.*$', text, re.M | re.I):
            if WALL_TIMEOUT.search(match.group(0)):
                timeouts.append(match.group(0).strip())
            else:
                return 'killed', match.group(0).strip()
    if timeouts:
        return 'timeout', timeouts[0]
    # a failure that no check, assertion or watchdog reported is no kill
    return 'error', f'make exited with {code} and no log says why'


def run_row(row, limit):
    tree = os.path.join(BUILD, row['id'])
    copy_tree(tree)
    path = os.path.join(tree, row['file'])
    with open(path) as source:
        lines = source.read().split('\n')
    number = int(row['line'])
    if number > len(lines) or lines[number - 1].strip() != row['old']:
        # a line that edits above it have moved is still the drawn line when it is the only one
        places = [index + 1 for index, text in enumerate(lines) if text.strip() == row['old']]
        if len(places) != 1:
            return 'line gone', f'{row["file"]}:{number} no longer reads as drawn'
        number = places[0]
    line = lines[number - 1]
    lines[number - 1] = line[:len(line) - len(line.lstrip())] + row['new']
    with open(path, 'w') as source:
        source.write('\n'.join(lines))
    status, detail = run_test(tree, row['test'], limit)
    return ('survived' if status == 'passed' else status), detail


def baseline(test, limit):
    tree = os.path.join(BUILD, f'base-{test}')
    copy_tree(tree)
    return run_test(tree, test, limit)


def uncommitted_rows(rows, table_path):
    path = os.path.relpath(table_path, ROOT)
    shown = subprocess.run(['git', '-C', ROOT, 'show', f'HEAD:{path}'], capture_output=True,
                           text=True)
    keys = ('id', 'file', 'line', 'old', 'new', 'test')
    head = {tuple(line.split('\t')[COLUMNS.index(key)] for key in keys)
            for line in shown.stdout.split('\n')
            if not line.startswith('#') and len(line.split('\t')) == len(COLUMNS)}
    return [row['id'] for row in rows if tuple(escape(str(row[key])) for key in keys) not in head]


RETIRED = ('no-build', 'line gone')


def record(results, table_path):
    with open(table_path) as table:
        lines = table.read().split('\n')
    for index, line in enumerate(lines):
        fields = line.split('\t')
        if not line.startswith('#') and len(fields) == len(COLUMNS) and fields[0] in results:
            fields[COLUMNS.index('status')] = escape(results[fields[0]][0])
            lines[index] = '\t'.join(fields)
    with open(table_path + '.new', 'w') as table:
        table.write('\n'.join(lines))
    os.replace(table_path + '.new', table_path)


def main():
    parser = argparse.ArgumentParser(description='apply each mutant to a copy and run its test')
    parser.add_argument('ids', nargs='*', help='rows to run, all enabled rows when none')
    parser.add_argument('--units', default='', help='enabled units, separated by spaces')
    parser.add_argument('--jobs', type=int, default=os.cpu_count())
    parser.add_argument('--limit', type=int, default=600, help='wall-clock seconds for each test')
    parser.add_argument('--block', default='sar_ufd', choices=sorted(BLOCKS))
    args = parser.parse_args()
    table_path = BLOCKS[args.block]['table']

    rows, _ = read_table(table_path)
    units = set(args.units.split())
    # a row that did not build or whose line is gone has left the table
    selected = [row for row in rows
                if (not units or row['unit'] in units) and (not args.ids or row['id'] in args.ids)
                and (args.ids or row['status'] not in RETIRED)]
    if not selected:
        print(f'[FAIL] mutants {args.block}: no row selected')
        return 1
    uncommitted = uncommitted_rows(selected, table_path)
    if uncommitted:
        print(f'[FAIL] mutants {args.block}: {" ".join(uncommitted)} not committed as drawn')
        return 1
    # a survivor with a proof of equivalence cites it as 'equivalent: ...' and is not a waiver
    waived = [row['id'] for row in rows
              if row['waiver'] and not row['waiver'].startswith('equivalent:')]
    if len(waived) > MAX_WAIVERS:
        print(f'[FAIL] mutants {args.block}: {len(waived)} waivers, at most {MAX_WAIVERS} allowed')
        return 1

    os.makedirs(BUILD, exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        tests = sorted({row['test'] for row in selected})
        for test, (status, detail) in zip(tests, pool.map(lambda t: baseline(t, args.limit), tests)):
            if status != 'passed':
                print(f'[FAIL] mutants {args.block}: {test} does not pass without a mutant ({status}: {detail})')
                return 1
        results = dict(zip([row['id'] for row in selected],
                           pool.map(lambda row: run_row(row, args.limit), selected)))
    record(results, table_path)

    failed = []
    for row in selected:
        status, detail = results[row['id']]
        waiver = status == 'survived' and row['waiver']
        if status != 'killed' and not waiver:
            failed.append(row['id'])
        note = (row['waiver'] if row['waiver'].startswith('equivalent:') else
                f'waived: {row["waiver"]}') if waiver else detail
        print(f'{row["id"]} {row["unit"]} {row["test"]} {status}' + (f', {note}' if note else ''))

    counts = {status: sum(result[0] == status for result in results.values())
              for status in ('killed', 'survived', 'no-build', 'line gone', 'timeout', 'error')}
    print(f'mutants {args.block}: {counts["killed"]} killed, {counts["survived"]} survived')
    others = ', '.join(f'{count} {status}' for status, count in counts.items()
                       if count and status not in ('killed', 'survived'))
    if others:
        print(f'mutants {args.block}: {others}, neither killed nor survived')
    if failed:
        print(f'[FAIL] mutants {args.block}: {" ".join(failed)} not killed')
        return 1
    print(f'[pass] mutants {args.block}: {len(selected)} rows')
    return 0


if __name__ == '__main__':
    sys.exit(main())
