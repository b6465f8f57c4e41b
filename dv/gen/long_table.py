#!/usr/bin/env python3
import argparse
import os
import re

# Each failure line of a run is named by the first pattern that it matches. A
# line that matches none is printed as it is, so no failure is left out.
FAILURES = (
    ('reads more often than once in 5 cycles', 'key read spacing'),
    ('AUTH_FAIL = ', 'AUTH_FAIL low'),
    ('was delivered before', 'stale retry range'),
    (r'WIN_A\+WIN_B\+WIN_R', 'wins differ from deliveries'),
    ('declared lost, yet line', 'lost with a good copy'),
    ('free output cycles after its report was due', 'loss marker late'),
    ('neither delivered nor lost', 'good copy neither delivered nor lost'),
    ('copy was .* cycles earlier', 'winner inversion'),
    ('tready low .* after truncated frame', 'padding holds tready too long'),
    ('gap without loss marker', 'sequence skipped without a loss marker'),
    ('did not finish within', 'time-out'),
)


def causes(log):
    found = []
    for line in log.splitlines():
        if not re.match(r'(ERROR|Error)\b', line):
            continue
        text = line.split(': model: ', 1)[-1].strip()
        name = next((short for pattern, short in FAILURES if re.search(pattern, text)), text)
        if name not in found:
            found.append(name)
    return found


def row(folder, seed, build):
    def read(name):
        try:
            with open(os.path.join(folder, name)) as f:
                return f.read()
        except OSError:
            return ''
    log = read('sim.log')
    rc = read('rc').strip()
    match = re.search(r'^NOTE run delivered (\d+) ', log, re.M)
    delivered = '{:,}'.format(int(match.group(1))) if match else 'none'
    seconds = read('seconds').strip() or '?'
    name = os.path.basename(folder)
    passed = rc == '0' and re.search(r'^PASS %s$' % re.escape(name), log, re.M)
    if passed:
        result = 'PASS'
    elif not log:
        result = 'FAIL: no simulation log'
    else:
        found = causes(log) or ['exit code %s' % (rc or 'missing')]
        result = 'FAIL: ' + ', '.join(found)
    return '| %s | %s | %s | %s | %s |' % (seed, build, delivered, seconds, result)


def main():
    parser = argparse.ArgumentParser(description='Table of the long random runs')
    parser.add_argument('--dir', required=True, help='folder of the top-level runs')
    parser.add_argument('--seeds', required=True)
    parser.add_argument('--builds', default='enc clear')
    args = parser.parse_args()
    print('| seed | build | packets delivered | run time (s) | result |')
    print('|---|---|---|---|---|')
    for seed in args.seeds.split():
        for build in args.builds.split():
            name = 'random_long.%s' % seed if build == 'enc' else 'random_long_clear.%s' % seed
            print(row(os.path.join(args.dir, name), seed,
                      'encrypted' if build == 'enc' else 'clear'))


if __name__ == '__main__':
    main()
