#!/usr/bin/env python3
import argparse
import collections
import os
import re
import subprocess
import sys

# Verilator gives some if, else and case arms as line points, so these count as branches too.
BRANCH_LINE_KINDS = ('if', 'else', 'elsif', 'case')
COVER_RE = re.compile(r'(?:\b(\w+)\s*:\s*)?\bcover\s+property\b')


def read_filelist(path, seen=None):
    seen = seen if seen is not None else []
    with open(path) as handle:
        for raw in handle:
            line = raw.split('//')[0].strip()
            if not line:
                continue
            if line.startswith('-f '):
                read_filelist(line[3:].strip(), seen)
            elif line.startswith('-') or line.startswith('+'):
                continue
            else:
                seen.append(os.path.normpath(line))
    return seen


def parse_spans(text):
    lines = set()
    for part in text.split(','):
        if not part:
            continue
        first, _, last = part.partition('-')
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(path, problems):
    points = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            if raw.startswith('#') or not raw.strip():
                continue
            match = re.match(r"^C '(.*)' (\d+)\s*$", raw)
            if not match:
                problems.append(f'{path}:{number}: unparsed coverage line')
                continue
            fields = {}
            for pair in match.group(1).split('\x01')[1:]:
                key, _, value = pair.partition('\x02')
                fields[key] = value
            fields['count'] = int(match.group(2))
            fields['f'] = os.path.relpath(os.path.abspath(fields.get('f', '')))
            points.append(fields)
    return points


def read_waivers(path, rtl_files, problems):
    waivers = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith('#'):
                continue
            parts = line.split(None, 2)
            span = re.fullmatch(r'(\d+)(?:-(\d+))?', parts[1]) if len(parts) > 1 else None
            if len(parts) < 3 or not span:
                problems.append(f'{path}:{number}: a waiver needs a file, a line range and a reason')
                continue
            name = os.path.normpath(parts[0])
            if name not in rtl_files and not name.startswith('rtl/chk/'):
                problems.append(f'{path}:{number}: {name} is not RTL or a checker')
            first = int(span.group(1))
            last = int(span.group(2) or first)
            waivers.append({'file': name, 'first': first, 'last': last, 'reason': parts[2], 'where': number,
                            'used': False})
    return waivers


def waived(waivers, name, line):
    for waiver in waivers:
        if waiver['file'] == name and waiver['first'] <= line <= waiver['last']:
            waiver['used'] = True
            return True
    return False


def known_failures(path):
    if not os.path.exists(path):
        return ''
    with open(path) as handle:
        return handle.read()


def collect_runs(runs_dir, known, problems):
    runs = []
    names = sorted(entry[:-3] for entry in os.listdir(runs_dir) if entry.endswith('.rc'))
    for name in names:
        with open(os.path.join(runs_dir, name + '.rc')) as handle:
            code = handle.read().strip()
        log_path = os.path.join(runs_dir, name + '.log')
        log = open(log_path, errors='replace').read() if os.path.exists(log_path) else ''
        data = sorted(os.path.join(runs_dir, item) for item in os.listdir(runs_dir)
                      if re.fullmatch(re.escape(name) + r'(_\d+)?\.dat', item))
        failed = code != '0' or '%Error' in log
        test = name.split('.')[0]
        status = 'passed'
        if failed:
            status = 'failed, known issue' if f'``{test}``' in known else 'failed'
            if status == 'failed':
                problems.append(f'run {name} failed and is not in the known-issues list')
        if not data:
            status += ', no data'
            if not failed:
                problems.append(f'run {name} passed but wrote no coverage data')
        runs.append((name, status, data))
    return runs


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def ranges(numbers):
    spans = []
    for number in sorted(numbers):
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ', '.join(str(a) if a == b else f'{a}-{b}' for a, b in spans)


def cover_properties(chk_dir):
    found = {}
    for entry in sorted(os.listdir(chk_dir)):
        if not entry.endswith('.sv'):
            continue
        path = os.path.join(chk_dir, entry)
        text = re.sub(r'//[^\n]*', '', open(path).read())
        for match in COVER_RE.finditer(text):
            keyword = match.start() + match.group(0).rfind('cover')
            line = text.count('\n', 0, keyword) + 1
            found[(path, line)] = match.group(1) or 'cover'
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--runs', required=True)
    parser.add_argument('--out', required=True)
    parser.add_argument('--waivers', required=True)
    parser.add_argument('--known-issues', required=True)
    parser.add_argument('--filelist', default='rtl/orw.f')
    parser.add_argument('--checkers', default='rtl/chk')
    parser.add_argument('--min', type=float, default=90.0)
    args = parser.parse_args()
    problems = []

    # runs and their data
    rtl_files = set(read_filelist(args.filelist))
    runs = collect_runs(args.runs, known_failures(args.known_issues), problems)
    data = [path for _, _, paths in runs for path in paths]
    if not runs or not data:
        print('coverage: no run left coverage data')
        return 1

    # merge
    merged = os.path.join(args.out, 'merged.dat')
    annotate = os.path.join(args.out, 'annotate')
    for command in (['verilator_coverage', '--write', merged] + data,
                    ['verilator_coverage', '--annotate-min', '1', '--annotate', annotate, merged]):
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode:
            print(result.stdout + result.stderr)
            print(f'coverage: {command[0]} failed')
            return 1
    points = read_points(merged, problems)
    waivers = read_waivers(args.waivers, rtl_files, problems)

    # lines and branches, summed over instances and runs
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    covers = collections.Counter()
    for point in points:
        name, kind, count = point['f'], point.get('t'), point['count']
        line = int(point.get('l', 0))
        if kind == 'user' and name.startswith(args.checkers + '/'):
            covers[(name, line)] += count
            continue
        if name not in rtl_files or kind not in ('line', 'branch'):
            continue
        for number in parse_spans(point.get('S', '')):
            lines[name][number] = lines[name].get(number, 0) + count
        if kind == 'branch' or point.get('o') in BRANCH_LINE_KINDS:
            key = (line, int(point.get('n', 0)), point.get('o', ''))
            branches[name][key] = branches[name].get(key, 0) + count

    # report per file
    report = [f'{"file":34} {"lines":>15} {"branches":>15} {"waived":>7}']
    detail = []
    totals = [0, 0, 0, 0]
    for name in sorted(rtl_files):
        line_hits = {number: count for number, count in lines[name].items() if not waived(waivers, name, number)}
        branch_hits = {key: count for key, count in branches[name].items() if not waived(waivers, name, key[0])}
        excluded = len(lines[name]) - len(line_hits) + len(branches[name]) - len(branch_hits)
        counts = [sum(1 for count in line_hits.values() if count), len(line_hits),
                  sum(1 for count in branch_hits.values() if count), len(branch_hits)]
        totals = [total + count for total, count in zip(totals, counts)]
        if not counts[1] and not counts[3] and not excluded:
            if any(waiver['file'] == name for waiver in waivers):
                for waiver in waivers:
                    waiver['used'] |= waiver['file'] == name
                report.append(f'{name:34} {"waived":>31}')
            elif re.search(r'^\s*module\b[\s\S]*\balways', re.sub(r'//[^\n]*', '', open(name).read()), re.M):
                problems.append(f'{name} has no coverage data from any run')
                report.append(f'{name:34} {"no data":>31}')
            else:
                report.append(f'{name:34} {"no procedural code":>31}')
            continue
        report.append(f'{name:34} {counts[0]:5}/{counts[1]:<5}{percent(counts[0], counts[1]):4.0f}% '
                      f'{counts[2]:5}/{counts[3]:<5}{percent(counts[2], counts[3]):4.0f}% {excluded:7}')
        missed_lines = [number for number, count in line_hits.items() if not count]
        missed_branches = sorted(key for key, count in branch_hits.items() if not count)
        if missed_lines or missed_branches:
            detail.append(f'{name}')
            if missed_lines:
                detail.append(f'  lines: {ranges(missed_lines)}')
            if missed_branches:
                detail.append('  branches: ' + ', '.join(f'{line} {kind}' for line, _, kind in missed_branches))
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    report.append(f'{"total":34} {totals[0]:5}/{totals[1]:<5}{line_total:4.1f}% '
                  f'{totals[2]:5}/{totals[3]:<5}{branch_total:4.1f}%')

    # cover properties of the checkers
    declared = cover_properties(args.checkers)
    cover_lines = ['', 'cover properties']
    tally = collections.Counter()
    for (path, line), label in sorted(declared.items()):
        if (path, line) not in covers:
            state = 'not compiled'
        elif waived(waivers, path, line):
            state = 'waived'
        else:
            state = 'hit' if covers[(path, line)] else 'missed'
        tally[state] += 1
        cover_lines.append(f'  {state:12} {path}:{line} {label} ({covers.get((path, line), 0)})')
    cover_lines.append('  ' + ', '.join(f'{count} {state}' for state, count in sorted(tally.items())))

    # waivers that match nothing
    for waiver in waivers:
        if not waiver['used']:
            problems.append(f'{args.waivers}:{waiver["where"]}: waiver matches no coverage point')

    # summary
    run_lines = ['runs'] + [f'  {status:22} {name}' for name, status, _ in runs]
    if tally['missed']:
        problems.append(f'{tally["missed"]} cover properties missed')
    if not totals[1] or not totals[3]:
        problems.append('no RTL line or branch was measured')
    if line_total < args.min:
        problems.append(f'line coverage {line_total:.1f}% is below {args.min:.0f}%')
    if branch_total < args.min:
        problems.append(f'branch coverage {branch_total:.1f}% is below {args.min:.0f}%')
    verdict = ['coverage: FAIL'] + ['  ' + item for item in problems] if problems else ['coverage: PASS']
    text = '\n'.join(run_lines + [''] + report + cover_lines + [''] + verdict) + '\n'
    with open(os.path.join(args.out, 'coverage.txt'), 'w') as handle:
        handle.write(text)
    with open(os.path.join(args.out, 'uncovered.txt'), 'w') as handle:
        handle.write('\n'.join(detail) + '\n')
    print(text, end='')
    print(f'uncovered lines and branches: {os.path.join(args.out, "uncovered.txt")}')
    return 1 if problems else 0


if __name__ == '__main__':
    sys.exit(main())
