#!/usr/bin/env python3
import argparse
import csv
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

COLUMNS = ('id', 'unit', 'file', 'line', 'class', 'operator', 'old', 'new', 'test', 'seed', 'proof', 'waiver')
UNITS = ('fe', 'acq', 'sfd', 'sts_feed', 'sts_corr', 'seg_comb', 'fp', 'csr')
UNIT_TESTS = ('acq', 'sts_corr', 'fp')
KILL = re.compile(r'^(mismatch|watchdog)\b|assertion failed', re.M | re.I)
MAX_WAIVERS = 2

SKIP = re.compile(r'^(//|`|\.|[a-z_]+\s*:\s*$|(begin|end|else|endcase|default\s*:)\b[\s;]*$|(import|typedef|localparam|'
                  r'parameter|input|output|logic|wire|genvar|for|function|module|assert|a_\w+)\b)')
CONTROL = re.compile(r'(^|_)(state|count|cnt|valid|ready|done|busy|en|enable|start|first|last|flag|hold|wait|'
                     r'step|match|arm|abort|idle|full|empty|pending|fired|on|left|delivered)(_r|_nxt)?$')
SWAP = {'+': '-', '-': '+', '&': '|', '|': '&', '^': '|', '&&': '||', '||': '&&', '<': '<=', '<=': '<',
        '>': '>=', '>=': '>', '==': '!=', '!=': '==', '<<': '>>', '>>': '<<', '>>>': '>>'}


def down(index):
    step = re.fullmatch(r'(.*?)([-+]?)(\d+)', index)
    if not step:
        return f'{index}-1'
    head, sign, number = step[1], step[2], int(step[3])
    if not head and not sign:
        return str(number - 1 if number else 1)
    if sign == '-':
        return f'{head}-{number + 1}'
    return f'{head}+{number - 1}' if number > 1 else head


def sites(line, in_reset):
    condition = re.match(r'(?:end else )?if \((.+)\) begin$', line)
    assignment = None if condition else re.match(r'(assign )?([\w.]+)(\[[^=]*\])?(\s*)(<=|=)\s*(.+);$', line)
    if not condition and not assignment:
        return None, []
    name = assignment[2] if assignment else ''
    at = condition.start(1) if condition else assignment.start(6)
    head, expression = line[:at], line[at:]
    found = []
    if condition and re.fullmatch(r'!?[\w.\[\]:]+', condition[1]):
        flipped = condition[1][1:] if condition[1].startswith('!') else '!' + condition[1]
        found += [('invert', f'{head}{flipped}) begin'), ('stuck', f"{head}1'b1) begin")]
    for match in re.finditer(r"(\d+)'([dbh])([0-9a-fA-F]+)\b", expression):
        base = {'d': 10, 'b': 2, 'h': 16}[match[2]]
        number = int(match[3], base)
        digits = format(number - 1 if number else 1, {'d': 'd', 'b': 'b', 'h': 'X'}[match[2]])
        found.append(('constant', head + expression[:match.start(3)] + digits + expression[match.end(3):]))
    for match in re.finditer(r'\[([\w+\-]+)(?::([\w+\-]+))?\]', expression):
        high, low = match[1], match[2]
        if low is None and re.fullmatch(r'[a-z]', high) or expression[match.end(1):match.end(1) + 1] == ':' and \
                high[-1:] in '+-':
            continue
        moved = f'[{down(high)}]' if low is None else f'[{down(high)}:{"0" if low == "0" else down(low)}]'
        found.append(('select', head + expression[:match.start()] + moved + expression[match.end():]))
    for match in re.finditer(r' (>>>|&&|\|\||<=|>=|==|!=|<<|>>|[-+&|^<>]) ', expression):
        found.append(('operator', head + expression[:match.start()] + f' {SWAP[match[1]]} ' +
                      expression[match.end():]))
    if in_reset and assignment and assignment[5] == '<=' and name not in expression:
        found.append(('reset', f'{head}{name};'))
    control = condition or CONTROL.search(name) or re.search(r"^1'b[01];$|==|!=|&&|\|\|", expression)
    return 'control' if control else 'datapath', found


def candidates(root, unit):
    listed = subprocess.run([str(root / 'scripts/flist'), 'rtl/cuwb.f'], capture_output=True, text=True,
                            check=True).stdout.split()
    lines = []
    for path in (p for p in listed if p.startswith(f'rtl/{unit}/')):
        text = (root / path).read_text().splitlines()
        if text and 'generated' in text[0]:
            continue
        checks = False
        reset = 0
        for number, raw in enumerate(text, 1):
            line = raw.split('//')[0].strip()
            checks = (checks or line.startswith('`ifndef SYNTHESIS')) and not line.startswith('`endif')
            reset = 1 if re.match(r'if \(!i_rst_n\) begin', line) else 0 if reset and line.startswith('end') else reset
            if checks or not line or SKIP.match(line):
                continue
            kind, found = sites(line, reset)
            if found:
                lines.append((kind, path, number, line, found))
    return lines


def shuffled(items, seed, label, scratch):
    source = scratch / 'random'
    with open(source, 'wb') as handle:
        for block in range(2048):
            handle.write(hashlib.sha256(f'{seed}\0{label}\0{block}'.encode()).digest())
    order = subprocess.run(['shuf', f'--random-source={source}', '-i', f'0-{max(len(items) - 1, 0)}'],
                           capture_output=True, text=True, check=True).stdout.split()
    return [items[int(i)] for i in order] if items else []


def draw(args, root):
    path = root / args.table
    if path.exists() and not args.add:
        raise SystemExit(f'mutants: {args.table} exists, and rows are only added to it')
    rows = list(csv.DictReader(open(path))) if path.exists() else []
    if any(row['seed'] == args.seed for row in rows):
        raise SystemExit(f'mutants: seed {args.seed} was used before')
    taken = {(row['file'], row['old']) for row in rows}
    args.build.mkdir(parents=True, exist_ok=True)
    pools = {}
    for unit in UNITS:
        lines = [c for c in candidates(root, unit) if (c[1], c[3]) not in taken]
        for kind in ('control', 'datapath'):
            pool = [c for c in lines if c[0] == kind]
            pools[unit, kind] = shuffled(pool, args.seed, f'{unit}/{kind}', args.build)
    drawn = []
    units = shuffled(list(UNITS), args.seed, 'units', args.build)
    while len(drawn) < args.count and any(pools.values()):
        for kind in ('control', 'datapath'):
            for unit in units:
                if pools[unit, kind] and len(drawn) < args.count:
                    _, file, number, line, found = pools[unit, kind].pop(0)
                    operator, new = shuffled(found, args.seed, f'{file}:{number}', args.build)[0]
                    drawn.append(dict(id=f'm{len(rows) + len(drawn) + 1:02d}', unit=unit, file=file, line=number,
                                      old=line, new=new, operator=operator, seed=args.seed, proof='', waiver='',
                                      test=f'test-unit-{unit}' if unit in UNIT_TESTS else 'test-top',
                                      **{'class': kind}))
    with open(path, 'w', newline='') as handle:
        table = csv.DictWriter(handle, COLUMNS, lineterminator='\n')
        table.writeheader()
        table.writerows(rows + drawn)
    print(f'mutants: {len(drawn)} rows drawn with seed {args.seed}')


def call(command, cwd, log, timeout):
    # own session, so that a time-out also stops the simulator under make
    environment = {k: v for k, v in os.environ.items() if k not in ('MAKEFLAGS', 'MFLAGS', 'MAKELEVEL')}
    with open(log, 'a') as handle:
        handle.write(' '.join(command) + '\n')
        handle.flush()
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT, env=environment,
                                   start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def apply(root, row, work):
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(root / 'rtl', work / 'rtl')
    if row.get('file'):
        target = work / row['file']
        lines = target.read_text().split('\n')
        number = int(row['line']) - 1
        if not 0 <= number < len(lines) or lines[number].strip() != row['old']:
            matches = [i for i, line in enumerate(lines) if line.strip() == row['old']]
            if len(matches) != 1:
                return None
            number = matches[0]
        lines[number] = lines[number][:len(lines[number]) - len(lines[number].lstrip())] + row['new']
        target.write_text('\n'.join(lines))
    listed = subprocess.run([str(root / 'scripts/flist'), 'rtl/cuwb.f'], capture_output=True, text=True,
                            check=True).stdout.split()
    unit = row['test'][len('test-unit-'):]
    if row['test'].startswith('test-unit-'):
        listed = [p for p in listed
                  if p.startswith(('rtl/pkg/', 'rtl/common/', f'rtl/{unit}/')) or p.endswith('_pkg.sv')]
    # Only the mutated file is read from the copy. Every other file keeps the
    # path of the product build, so that Verilator writes the same C++ for it
    # and ccache does not compile it again.
    (work / 'rtl.f').write_text(''.join(f'{work / p if p == row.get("file") else p}\n' for p in listed))
    return listed


def run_test(root, row, work, timeout, jobs):
    test = row['test']
    make = ['make', '-C', str(root), '--no-print-directory']
    log = work / 'test.log'
    if test.startswith('test-unit-'):
        unit = test[len('test-unit-'):]
        steps = [[test, 'UNIT_COMMON=', f'UNIT_RTL_{unit}=-f {work}/rtl.f', f'UNIT_BUILD={work}/unit',
                  f'UNIT_JOBS={jobs}']]
    else:
        tb = ['-f', 'dv/tb/tb.mk', f'TB_BUILD={work}/tb', f'TB_RTL_F={os.path.relpath(work / "rtl.f", root)}',
              f'TB_JOBS={jobs}']
        if test == 'test-top':
            steps = [['test-top'] + tb[2:]]
        else:
            steps = [['tb-build'] + tb, [f'{work}/tb/run/{test}/result'] + tb]
    for step in steps:
        status = call(make + step, root, log, timeout)
        if status is None:
            return 'timed out'
        if step[0] == 'tb-build' and status != 0:
            return 'not built'
    output = log.read_text(errors='replace') + ''.join(p.read_text(errors='replace') for p in work.rglob('sim.log'))
    built = list(work.rglob('*__ver.d'))
    if not built or 'testbench not built' in output:
        return 'not built'
    if row.get('file') and str(work / row['file']) not in ''.join(p.read_text() for p in built):
        return 'error'
    result = (work / 'tb/run' / test / 'result') if not test.startswith('test-') else None
    failed = status != 0 or result is not None and not result.read_text().startswith('PASS')
    if failed:
        return 'killed' if KILL.search(output) else 'error'
    if row.get('proof'):
        proof = root / row['proof']
        gold = subprocess.run([str(root / 'scripts/flist'), 'rtl/cuwb.f'], capture_output=True, text=True,
                              cwd=root).stdout.split()
        (work / 'gold.f').write_text(''.join(f'{root / p}\n' for p in gold))
        (work / 'gate.f').write_text(''.join(f'{work / p}\n' for p in gold))
        for wrapper in proof.parent.glob(f"{row['id']}_*.sv"):
            shutil.copy(wrapper, work / wrapper.name)
        status = call(['eqy', '-f', '-d', str(work / 'proof'), str(proof)], work, work / 'proof.log', timeout)
        return 'timed out' if status is None else 'equivalent' if status == 0 else 'survived'
    return 'waived' if row.get('waiver') else 'survived'


def run(args, root):
    if subprocess.run(['git', '-C', str(root), 'diff', '--quiet', 'HEAD', '--', args.table]).returncode:
        raise SystemExit(f'mutants: commit {args.table} before a run')
    rows = list(csv.DictReader(open(root / args.table)))
    if sum(bool(row['waiver']) for row in rows) > MAX_WAIVERS:
        raise SystemExit(f'mutants: more than {MAX_WAIVERS} waivers')
    rows = [r for r in rows if r['unit'] in args.units.split() and (not args.ids or r['id'] in args.ids.split())]

    def group(test):
        return test if test.startswith('test-unit-') else 'top'

    # Every test in use must pass without a mutant, and the top-level cases
    # share one build. A row is built only after the baseline build of its
    # test, whose objects ccache then hands to the row.
    built = {group(r['test']): threading.Event() for r in rows}

    def baseline(tests):
        work = args.build / f'baseline-{group(tests[0])}'
        apply(root, {'test': tests[0]}, work)
        verdicts = []
        try:
            for test in tests:
                verdicts.append((test, run_test(root, {'test': test}, work, args.timeout, args.build_jobs)))
                built[group(test)].set()
        finally:
            built[group(tests[0])].set()
        return verdicts

    def one(row):
        built[group(row['test'])].wait()
        work = args.build / row['id']
        if apply(root, row, work) is None:
            return row['id'], 'gone'
        return row['id'], run_test(root, row, work, args.timeout, args.build_jobs)

    # The rows start while the baselines still run, the unit rows first
    # because their baselines build quickly. A failed baseline overrides the
    # verdicts of its rows.
    tests = sorted({r['test'] for r in rows})
    groups = [[t] for t in tests if t.startswith('test-unit-')]
    groups += [[t for t in tests if not t.startswith('test-unit-')]]
    ordered = sorted(rows, key=lambda r: group(r['test']) == 'top')
    with ThreadPoolExecutor(args.jobs) as pool:
        baselines = pool.map(baseline, filter(None, groups))
        verdicts = dict(pool.map(one, ordered))
        broken = {test for tested in baselines for test, verdict in tested if verdict != 'survived'}
        results = [(row, 'error' if row['test'] in broken else verdicts[row['id']]) for row in rows]

    passed = sum(verdict == 'killed' for _, verdict in results)
    failed = sum(verdict not in ('killed', 'equivalent', 'waived') for _, verdict in results)
    lines = [f"{row['id']} {row['unit']} {row['test']} {verdict}" for row, verdict in results]
    lines += [f'baseline {test} fails' for test in sorted(broken)] + [f'{passed} passed, {failed} failed']
    (args.build / 'results.txt').write_text('\n'.join(lines) + '\n')
    print('\n'.join(lines))
    return 0 if failed == 0 and passed > 0 else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--root', type=Path, default=Path(__file__).resolve().parent.parent)
    parser.add_argument('--table', default='dv/mutants.csv')
    parser.add_argument('--build', type=Path, default=None)
    commands = parser.add_subparsers(dest='command', required=True)
    drawing = commands.add_parser('draw')
    drawing.add_argument('--seed', required=True)
    drawing.add_argument('--count', type=int, default=30)
    drawing.add_argument('--add', action='store_true')
    running = commands.add_parser('run')
    running.add_argument('--units', default=' '.join(UNITS))
    running.add_argument('--ids', default='')
    running.add_argument('--timeout', type=int, default=1800)
    running.add_argument('--jobs', type=int, default=1)
    running.add_argument('--build-jobs', type=int, default=2)
    args = parser.parse_args()
    root = args.root.resolve()
    args.build = (args.build or root / 'build/mutants').resolve()
    args.build.mkdir(parents=True, exist_ok=True)
    return draw(args, root) if args.command == 'draw' else run(args, root)


if __name__ == '__main__':
    sys.exit(main())
