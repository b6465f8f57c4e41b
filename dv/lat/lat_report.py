#!/usr/bin/env python3
"""Per-packet latency breakdown from the probe's EV lines of one run."""
import collections
import sys

CLS = ['FAIL', 'HOLDOFF', 'SYNC', 'LATE', 'IN_ORDER', 'INSIDE', 'AHEAD', 'STALE', 'RESET', 'DROP']
LINE_STAGES = ['S', 'T', 'E', 'V', 'RV', 'RH', 'C', 'D', 'FV', 'FH']


def load(path):
    events = []
    with open(path) as f:
        for text in f:
            if not text.startswith('EV '):
                continue
            _, t, tag, line, ch, seq, detail = text.split()
            events.append((int(t), tag, int(line), int(ch), int(seq), int(detail)))
    return events


def main():
    test, path = sys.argv[1], sys.argv[2]
    events = load(path)
    pkt = collections.defaultdict(lambda: {'line': {0: {}, 1: {}}, 'out': None})
    detach = []
    drains = []
    decisions = collections.defaultdict(list)
    for t, tag, line, ch, seq, detail in events:
        p = pkt[(ch, seq)]
        if tag == 'C':
            p['line'][line].setdefault('C', t)
            p['line'][line]['cls'] = CLS[detail]
            decisions[ch].append((t, seq, line, CLS[detail]))
        elif tag in ('L', 'S', 'T', 'E', 'V', 'RV', 'RH', 'FV', 'FH', 'ST'):
            if tag in ('RV', 'RH') and detail == 2:
                line = 1
            p['line'][line].setdefault(tag, t)
            if tag == 'RH':
                p['line'][line]['src'] = detail
        elif tag == 'D':
            p['line'][line].setdefault('D', t)
            p['line'][line]['disp'] = detail
        elif tag == 'O':
            if p['out'] is None and detail == 0:
                p['out'] = (t, line)
        elif tag == 'LO' and detail == 2:
            detach.append((t, ch))
        elif tag in ('DV', 'DH'):
            drains.append((t, tag, ch, seq, line))

    # IN-ORDER LATENCY
    rows = []
    for key, p in pkt.items():
        if p['out'] is None:
            continue
        out_t, out_line = p['out']
        win = 1 if out_line == 2 else out_line
        w = p['line'][win]
        if w.get('cls') not in ('IN_ORDER', 'SYNC') or 'FH' not in w:
            continue
        lasts = [p['line'][l]['L'] for l in (0, 1) if 'L' in p['line'][l]]
        if not lasts:
            continue
        ready = min(lasts)
        rows.append((out_t - ready, key, ready, win, p))
    rows.sort(key=lambda r: r[0])
    if not rows:
        print('no in-order packets')
    else:
        lat = [r[0] for r in rows]
        print('%s: %d in-order packets, latency min %d max %d' % (test, len(lat), lat[0], lat[-1]))
        hist = collections.Counter(lat)
        print('histogram: ' + ' '.join('%d:%d' % (k, hist[k]) for k in sorted(hist)))
        # stage deltas over every in-order packet, from the winner's last beat
        deltas = collections.defaultdict(list)
        for _, key, ready, win, p in rows:
            w = p['line'][win]
            prev = ready
            for st in LINE_STAGES + ['O']:
                t = p['out'][0] if st == 'O' else w.get(st)
                if t is None:
                    continue
                deltas[st].append(t - prev)
                prev = t
        print('stage step from the previous point: typical (median) / max')
        for st in LINE_STAGES + ['O']:
            d = sorted(deltas[st])
            if d:
                print('  %-3s %3d / %3d' % (st, d[len(d) // 2], d[-1]))
        print('worst packets (cycles after the earliest last beat; other copy in brackets):')
        hdr = 'lat  ch seq         win ' + ' '.join('%4s' % s for s in LINE_STAGES) + '    O  cls'
        print(hdr)
        for r in rows[-25:][::-1]:
            latv, key, ready, win, p = r
            w = p['line'][win]
            o = p['line'][1 - win]
            cells = []
            for st in LINE_STAGES:
                cells.append('%4s' % (w[st] - ready if st in w else '-'))
            other = ' '.join('%s%+d' % (st, o[st] - ready) for st in ('L', 'V', 'RH', 'C') if st in o)
            print('%3d  %2d %-11d %s   %s %4d  %s [%s %s]' % (
                latv, key[0], key[1] % 10 ** 11, 'ABR'[p['out'][1]], ' '.join(cells),
                p['out'][0] - ready, w.get('cls'), other, o.get('cls', '')))

    # RELEASES
    if detach:
        print()
        print('releases (cycles after the fill verdict; fill last beat in brackets)')
        print('fill ch seq          line  V  RH   C  LO   DV  DH   O(first visible)')
        for t, ch in detach:
            prior = [d for d in decisions[ch] if d[0] < t]
            if not prior:
                continue
            dt, seq, line, cls = prior[-1]
            f = pkt[(ch, seq)]['line'][line]
            v = f.get('V', dt)
            dv = next((d for d in drains if d[0] >= t and d[2] == ch and d[1] == 'DV'), None)
            dh = next((d for d in drains if d[0] >= t and d[2] == ch and d[1] == 'DH'), None)
            outs = []
            if dv is not None:
                q = pkt[(ch, dv[3])]
                if q['out'] is not None:
                    outs.append(q['out'][0])
            fo = pkt[(ch, seq)]['out']
            if fo is not None:
                outs.append(fo[0])
            print('%2d %-11d %s  %s %3s %3d %3d %4s %3s %4s  [L %s] %s' % (
                ch, seq % 10 ** 11, 'AB'[line], 0, f.get('RH', 0) - v, dt - v, t - v,
                dv[0] - v if dv else '-', dh[0] - v if dh else '-',
                min(outs) - v if outs else '-', f.get('L', 0) - v, cls))


if __name__ == '__main__':
    main()
