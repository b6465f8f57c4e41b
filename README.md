# Balsam-FH

Balsam-FH is a two-line encrypted market-data feed handler for the receive path of a
network-accelerator ASIC. It takes the A and B copies of an AES-GCM encrypted
multicast feed from two 25GbE MACs at 128 bits per cycle, decrypts and
authenticates every packet, keeps the first verified copy of each sequence for 32
channels with 64-bit sequence spaces, fills gaps from the peer line or a
retransmission server, and delivers every channel's messages exactly once and in
order. The block runs on one 333 MHz clock with one active-low asynchronous reset.

```
 line A MAC --> rx_parse A --> aes_ctr A / ghash A --> verdict_buf A --+--> deliver --> messages
                    |                                      ^   |        |      ^
 line B MAC --+     +-- key_store (keys, H powers)        |   +--> reorder ---+
 reply MAC ---+--> rx_parse B --> aes_ctr B / ghash B --> verdict_buf B      ^
                                                           | verdicts       | list ops
 AXI4-Lite --> csr (registers, counters, irq)              v               |
                                        retx_if <--> gap_mgr <--> seq_arb --+
                                           |
                                           +--> request MAC
```

Two builds ship with the same ports. `bfh_top_enc` is the encrypted build.
`bfh_top_clear` serves the unencrypted feed and has no AES-GCM units.

## Documents

| document | contents |
|---|---|
| `doc/interface.rst` | ports, wire format, sequencing rules, registers, reset and targets |
| `doc/architecture.rst` | units, records between them, RAMs, ordering, budgets, protocol models |
| `doc/design_review.rst` | plan faults with their fixes and covering tests |
| `doc/test_plan.rst` | what each test drives and checks |
| `sw/bfh_regs.h` | register header for software |
| `tools/README.rst` | the tools behind each make target, with versions |

## Folders

| folder | contents |
|---|---|
| `rtl/` | package, cores, tops and their `.f` file lists |
| `rtl/units/` | one folder of units, one module per file |
| `rtl/common/` | RAM, FIFO and skid buffer wrappers |
| `rtl/gen/` | generator of the one constant table (AES S-box) |
| `dv/unit/` | unit testbenches, each with its file list and seeds |
| `dv/top/`, `dv/gen/` | top-level testbench, reference model and frame generator |
| `dv/lat/` | latency probes bound into the top-level testbench, outside `make test` |
| `dv/gates/` | gate-level testbench of the reset check and the netlist file lists |
| `dv/mutants/` | mutant table, its draw and its runner |
| `dv/tests/cases/` | stimulus kept from long random runs after shrinking |
| `model/` | Murphi protocol models |
| `formal/` | formal proofs of the sequencing core, the gap manager and the verdict buffer |
| `syn/` | synthesis constraints |
| `syn/layout/` | layout config, layout tops of the reduced and stage runs, the macro placement step and the report check |
| `tools/` | tool commands of the flow |

## Running

The test command is:

```
make lint test elab coverage formal mutants
```

It needs Python 3 with the packages pinned in `dv/requirements.txt`, Verilator,
slang, SymbiYosys, eqy and Yosys with the Yices and Bitwuzla solvers, the simulator
and the synthesis tool named in `tools/README.rst`. `.ci/run` installs the compiler
and the Python packages, runs these targets one at a time with `-j$(nproc)`, and
ends with a count of passed and failed targets. `make model` runs the protocol
models (rumur), `make synth` the synthesis runs, `make pnr` the layouts with their
equivalence checks and `make gates` the gate-level runs, all outside CI.

| target | what it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on both tops, waivers with reasons in `rtl/lint_waivers.vlt` |
| `test` | every unit test on its seeds, then every top-level test |
| `elab` | elaboration of both tops, refusing latches, loops and undriven or multiply driven nets |
| `coverage` | line and branch coverage of rtl/ under Verilator over the unit and top-level tests, at least 90 % each, every cover point hit, exclusions with reasons in `dv/coverage_waivers.vlt` |
| `formal` | the SymbiYosys proofs in `formal/` |
| `formal-known` | proofs not yet decided, each with its reason in `formal/formal.mk` |
| `mutants` | every row of `dv/mutants/table.csv` on its own copy of the tree |
| `unit-NAME`, `top-NAME` | one test |
| `random-seeds SEEDS="..."` | the random top-level test on further seeds |
| `random-long SEEDS="..."` | the long mode of the random test on further seeds, both builds, with the table of the runs |
| `random-long-all` | the long mode on seeds 1 to 20, both builds, the runs of section Long random runs |
| `random-long-coverage SEEDS="..."` | the long mode in the coverage build, with its line, branch and cover point figures alone |
| `model` | the protocol models |
| `synth`, `synth-NAME` | synthesis of the full top and of each unit |
| `pnr`, `pnr-NAME` | place and route of each layout run, the check of its reports and the equivalence check of its routed netlist |
| `equiv`, `equiv-NAME` | the equivalence check of routed netlists alone |
| `gates`, `gates-top`, `gates-reset` | the synthesized full top in the simulator: one top-level test, and a reset from unknown values (after `make synth-bfh_top_enc`) |

A top-level test listed in `TOP_KNOWN_FAIL` (`dv/top/test.mk`) still runs and
prints its result but does not fail `make test`. The coverage run also runs it
and leaves its data out of the merge, and the report names it.

## Features

Built and tested at the top level on both builds, except the items marked as
encrypted build only:

- Ethernet with an optional VLAN tag, IPv4 and UDP checks, 64-entry flow lookup,
  runt, truncation and MAC error handling with padding of announced packets, and
  frames on the reply port that are not replies dropped and counted in
  `NOT_REPLY`
- AES-128 and AES-256 GCM at one block per cycle per line, four-lane GHASH, key
  store with two slots per channel, background key load, commit and retire
  (encrypted build only)
- hitless key rotation: the first packet verified under the newer slot starts a
  per-channel grace window of `GRACE` time units, after which the older slot is
  invalidated, with grace bits in `KEY_SLOTc` and the expiry in `KEY_GRACEc`
  (encrypted build only)
- first verified copy wins, duplicate and stale drops, gaps with peer wait,
  retransmission requests with backoff, pacing, reply timeout and loss declaration,
  request ranges read again when the frame is built, and loss reports taken round
  robin over the gap table
- session reset with hold-off, where the new session's first packet is held and
  released behind the old session's data, so its line never waits
- a park per line with an entry for every packet slot, where the verdicts of a
  channel whose held data is being released wait without holding their line,
  drops that change only counters are decided at once, one release of several
  steps runs at a time with one-step releases beside it, the two lines' verdicts of a channel are taken in the order of their
  verification, and the gap table holds the loss declarations of a channel with
  parked verdicts
- reorder buffer of 2048 cells with per-channel chains, exhaustion handling at
  `LOW_WATER`, and a per-channel drain with a short, a long and four lead lanes, so one
  channel's backlog delays only that channel
- three release streams per line beside a store engine, dispositions taken in
  any order, and message splitting with per-channel tickets across the line
  streams and the drain lanes, where a packet's first message goes ahead of the
  later messages of packets already leaving; a front stream of four slots per
  line sends the first message of a packet that finds the three streams taken;
  framing checks
- AXI4-Lite registers, per-channel 48-bit counters, per-line error counters,
  gap-lost and line-stale interrupts; the clear build answers every key register
  with SLVERR

The clear build runs every top-level scenario that needs no key or tag (58 of the
64) and the random test on the same seeds as the encrypted build.

## Measured results

Figures come from the top-level tests of `make test`, seed 1, on the committed
design. Each row names the make target that measured it.

| target | requirement | measured | make target |
|---|---|---|---|
| throughput | both lines at 25 Gb/s of back-to-back 128-byte frames while replies arrive at 5 Gb/s, nothing dropped | 24.81 and 24.85 Gb/s on lines A and B, 5.36 Gb/s of replies, no MAC FIFO overflow, high-water 16, 224 and 96 bytes of 2048 | `make top-throughput` |
| latency | at most 24 cycles from the last input beat to the first message beat | minimum 16, maximum 21 over 802 in-order packets (21 with seed 3, 21 with a 100-cycle server delay, 21 with a 40 us server delay); 14 to 21 over 78 in-order packets with short packets right behind 1400-byte packets of another channel, 14 to 22 over 97 with two packets of one channel ahead of them | `make top-throughput`, `make top-throughput.3`, `make top-throughput_short`, `make top-throughput_round_trip`, `make top-latency_mixed`, `make top-latency_streams` |
| peer fill | within 8 cycles of the fill's verdict | 4 cycles by the port-side method of the specification, 4 at full load with seed 3, 5 while another channel drains a 40 us backlog, 2 right after another channel released 400 packets | `make top-timing`, `make top-throughput.3`, `make top-drain_backlog`, `make top-drain_queue` |
| retransmission request | within 32 cycles of the wait timer expiring | at most 24 cycles, counted from the last input beat of the gap-opening copy plus the peer wait, so the verdict latency is included | `make top-timing` |
| reorder storage | packets above a gap held for a 40 us round trip at full line rate without stalling other channels | one channel at 15 of 16 line slots with a 40 us server delay: backlog peak 865 of 2048 cells, other channels' latency 16 to 21 cycles, no MAC FIFO overflow | `make top-drain_backlog` |

The loss model of the throughput test drops bursts of 11 sequences on both lines,
one burst every 54 sequences, with a server delay of 1500 cycles. Messages are 2 to
4 per packet and at most 32 bytes each, so at most two output beats each. The rates
are those of the frames offered on the wire, with preamble and gap, up to the end of
the line traffic, so replies that arrive after the lines stop are not counted. Seed
1 of the test has no peer fill that the port-side method can measure.

The latency figures count every in-order packet. The backlog peak is counted from
the ports: packets of the busy channel whose first good copy had arrived and that
had not left the output, one cell per 64 bytes of text.

The same targets on the clear build, whose frames are 16 bytes shorter because
they carry no tag:

| target | measured | make target |
|---|---|---|
| throughput | 24.87 and 24.77 Gb/s on lines A and B, 5.37 Gb/s of replies, no MAC FIFO overflow, high-water 16, 240 and 96 bytes of 2048 | `make top-throughput_clear` |
| latency | minimum 10, maximum 14 over 795 in-order packets (13 with a 100-cycle server delay, 14 with a 40 us server delay); 9 to 11 over 78 in-order packets with short packets right behind 1400-byte packets of another channel, 9 to 12 over 97 with two packets of one channel ahead of them | `make top-throughput_clear`, `make top-throughput_short_clear`, `make top-throughput_round_trip_clear`, `make top-latency_mixed_clear`, `make top-latency_streams_clear` |
| peer fill | 1 cycle, 2 at full load, 3 while another channel drains a 40 us backlog, 1 right after another channel released 400 packets | `make top-timing_clear`, `make top-throughput_clear`, `make top-drain_backlog_clear`, `make top-drain_queue_clear` |
| retransmission request | at most 14 cycles | `make top-throughput_clear`, `make top-timing_clear` |
| reorder storage | 40 us server delay with texts of two cells: backlog peak 1730 of 2048 cells, other channels' latency 10 to 13 cycles, no MAC FIFO overflow | `make top-drain_backlog_clear` |
| latency of other channels | 9 to 12 cycles during reorder exhaustion, 9 to 12 with the reorder buffer full, 9 to 12 while a session reset releases a 400-packet backlog | `make top-reorder_low_water_clear`, `make top-reorder_full_clear`, `make top-drain_reset_clear` |
| loss declaration and request pacing | 430, 830, 1280 and 1990 cycles for retry limits 0, 1, 3 and 5; at least 152 cycles between requests with `REQ_PACING` 150 | `make top-loss_bound_clear`, `make top-req_pacing_clear` |

Figures of `release_overlap` by case, net of the messages that the limits do
not count (latency target 24 cycles, peer fill 8). The cases are two session
resets whose new sessions start on lines A and B in one cycle (a), two
channels releasing 21 loss markers each (b), fills of two channels in one
cycle and their second fills 30 cycles later behind the pending drains (c), a
restart whose new session runs on both lines in the same cycles with another
channel's packets right behind (d), fills of two channels in one cycle
that take the short and long lanes ahead of a heartbeat fill (e), and late
copies that fill the lowest gaps of five channels within 20 cycles, ahead of a
heartbeat fill whose released packet finds the four lead lanes and the short
lane taken (f).

| case | latency, encrypted | peer fill over the in-order latency, encrypted | latency, clear | peer fill, clear |
|---|---|---|---|---|
| a | 20 to 22 cycles over 20 packets | at most 0 cycles over 5 fills | 8 to 11 over 21 | at most 0 over 5 |
| b | 20 to 22 over 16 | at most 1 over 9 | 8 to 11 over 16 | at most 1 over 9 |
| c | 20 to 22 over 25 | at most 0 over 3 | 8 to 11 over 26 | at most 0 over 3 |
| d | 20 to 23 over 30 | at most 1 over 6 | 8 to 12 over 33 | at most 1 over 6 |
| e | 22 over 25 | at most 5 over 3 | 11 over 26 | at most 2 over 3 |
| f | 22 over 27 | at most 3 over 3 | 11 over 27 | at most 4 over 3 |

The targets `make top-release_overlap` and `make top-release_overlap_clear`
measured them. The zero-message fills of cases e and f released their packets
35 and 94 cycles after their last input beats (17 and 83 on the clear build),
most of it behind the message in progress at the output.

Further top-level figures:

| figure | value | make target |
|---|---|---|
| latency of other channels while a session reset releases a 400-packet backlog | 17 to 22 cycles over 370 packets | `make top-drain_reset` |
| latency of another channel during reorder exhaustion | 13 to 22 cycles over 211 packets, no line held back | `make top-reorder_low_water` |
| latency of another channel with the reorder buffer full | 13 to 21 cycles over 238 packets | `make top-reorder_full` |
| loss declaration for retry limits 0, 1, 3 and 5 | 440, 830, 1280 and 1990 cycles after the last input beat above the gap, against 400, 800, 1250 and 1960 cycles of programmed bound | `make top-loss_bound` |
| request pacing under request-port backpressure, `REQ_PACING` 150 | at least 152 cycles between first beats taken | `make top-req_pacing` |
| declaration of a gap whose deadline falls while its channel's copies wait for the channel's own release of 41 lost gaps | reported at most 220 cycles after its programmed deadline (210 on the clear build), against 5,578 cycles of hold and 440 of report; a gap whose fill is verified before its deadline and waits with them is filled, not lost | `make top-loss_hold`, `make top-loss_hold_clear` |
| peer fill behind its channel's leaving run of 31 packets while another channel's reset releases 62 gap entries | first beat 41 cycles after the fill's last input beat (25 on the clear build), 3 cycles (1) net, counted from the later of its verdict and the run's last beat | `make top-release_start`, `make top-release_start_clear` |
| line A held while its park fills behind 29 queued session resets, clear build | 72 cycles with a beat offered and not taken, longest run 52, MAC FIFO high-water 896 bytes, line B not held, the other channel's latency 10 to 17 cycles net | `make top-failover_park_clear` |
| latency of short packets of three channels right behind one 1390-byte message of another channel on their line | at most 89 cycles (92 on the clear build), and 13 to 14 net of the messages the limit does not count (9 to 10), over all 156 in-order packets | `make top-latency_message`, `make top-latency_message_clear` |

Unit figures:

| figure | value | make target |
|---|---|---|
| parser input rate, back-to-back 128-byte frames | 1.000 beat per cycle on each build | `make unit-rx_parse` |
| AES and GHASH rate | 1.000 record per cycle | `make unit-aes_ghash` |
| last input beat to verdict, 128-byte frame | 12 to 15 cycles (budget 15) | latency probe, `make -f Makefile -f dv/lat/lat.mk lat-throughput` |
| key load, commit to slot valid | 143 to 145 cycles (AES-128), 158 (AES-256) | `make unit-key_store` |
| request accepted to first request beat, with the range read from the gap table | 3 cycles | `make unit-retx_if` |
| loss report of a higher gap entry while two lower entries are declared lost again and again, each event taken 8 cycles after it is raised | 23 cycles after its declaration, 2 events ahead of it | `make unit-gap_mgr` |
| release to first beat of a short run while another channel drains 300 packets | 2 to 4 cycles over seeds 1 to 3 | `make unit-reorder` |
| wait of another channel's verdict while a release with due gap events runs | at most 1 cycle | `make unit-seq_arb` |
| offer to acceptance of other channels' verdicts while two releases decided in one cycle overlap and a flush discards parked verdicts | at most 3 cycles over the four seeds | `make unit-seq_arb` |
| wait between beats of a channel whose items queue behind its own release chain | at most 7 cycles for one chain, 14 for two interleaved chains | `make unit-reorder` |
| release to first beat shown of the sixth of six runs of idle channels released in a row while deliver takes nothing, which starts in the empty long lane with its first packet marked | 2 cycles | `make unit-reorder` |
| first beat of a seventh such run, queued, after the last beat of the lead lane that deliver empties first | 3 cycles | `make unit-reorder` |
| rest of a run started in the lead lane, shown after deliver reports the end of its first packet | 2 cycles | `make unit-reorder` |
| stores refused while a cell is unreserved, in runs of stores with both writers busy, when the buffer is filled to its last cell and after cells are freed into a full buffer | none, and no cycle with a cell unreserved and no packet handle offered; no writer wait during 60 stores in consecutive cycles | `make unit-reorder` |
| line-stale event after the timeout of its channel's active period has passed, with the low word of the time past 2^31, across its wrap and with a time step of 2^21 units a cycle | at most 65 cycles over 114 events on each seed, none before the timeout | `make unit-seq_arb` |
| exhaustion request after the store op that takes the unreserved cells one below `LOW_WATER` | 2 cycles, none while they stand at the mark | `make unit-reorder` |
| declaration of a gap whose channel is held across its deadline | in the cycle the hold falls, 0 cycles after it; with a full table under the hold the eviction is issued and the 63 other gaps are declared in the cycle of the fall | `make unit-gap_mgr` |
| first request after a `PEER_WAIT` write around a gap's opening | after the new wait for a write in the cycle before the opening, after the old wait for a write in or after it | `make unit-gap_mgr` |
| disposition to first beat of a delivery pooled behind three held streams, on a front slot, and of a second one behind it | 1 cycle each | `make unit-verdict_buf` |
| first beat of a fifth led delivery while the four front slots' first messages are held 40 cycles after its disposition | 47 to 50 cycles after its disposition, 4 after the report that frees its slot | `make unit-verdict_buf` |
| first message of a front slot behind a long packet of two-beat messages, less the beats of the message in progress | 1 cycle, as on a release stream | `make unit-deliver` |
| first message of a marked packet of the short or long lane behind a long line packet of two-beat messages, less the beats of the message in progress alone | 3 cycles, the idle latency of the lane (7 in a trial with the mark cleared, which the test rejects) | `make unit-deliver` |

## Synthesis

Synthesis at the ASAP7 slow corner, with the RAMs as macros (`make synth`,
outside CI). Synthesis does not build for the clock. It frees the period at a
fixed price of period against area, so that a netlist does not depend on how
much room the clock leaves (`tools/README.rst`). The estimate is 3000 ps less the
period that the layout-aware estimate reaches (given in brackets), which is its
worst slack at 333 MHz because the port delays are fixed times. The static
figure is the slack at 333 MHz of the netlist as written, with ideal clocks and
before repair. Each unit runs alone with the port delays of `syn/bfh.sdc`.
Figures are in ps, and every run must meet 333 MHz with at least 25 ps in both.

| run | cells | registers | macros | estimate (period) | static |
|---|---|---|---|---|---|
| `bfh_top_enc` | 1,058,090 | 175,678 | 95 | +1104.4 (1895.6) | +789.8 |
| `bfh_rx_parse` | 11,017 | 1,389 | 0 | +1677.7 (1322.3) | +1710.5 |
| `bfh_key_store` | 26,712 | 5,252 | 10 | +1740.7 (1259.3) | +1432.8 |
| `bfh_aes_ctr` | 127,732 | 8,203 | 0 | +1910.2 (1089.8) | +1808.3 |
| `bfh_ghash` | 41,453 | 3,310 | 0 | +1950.9 (1049.1) | +1987.4 |
| `bfh_verdict_buf` | 53,354 | 10,951 | 10 | +1011.4 (1988.6) | +952.6 |
| `bfh_seq_arb` | 84,905 | 18,594 | 4 | +1039.4 (1960.6) | +1017.9 |
| `bfh_gap_mgr` | 105,712 | 16,167 | 0 | +1301.1 (1698.9) | +994.8 |
| `bfh_reorder` | 144,005 | 28,432 | 61 | +1682.3 (1317.7) | +1476.0 |
| `bfh_deliver` | 174,467 | 37,537 | 0 | +1297.0 (1703.0) | +1120.9 |
| `bfh_retx_if` | 17,460 | 3,901 | 0 | +1450.9 (1549.1) | +1455.4 |
| `bfh_csr` | 71,652 | 20,992 | 0 | +1615.0 (1385.0) | +1455.2 |

The rows of the full top, `bfh_seq_arb` and `bfh_reorder` come from `make
synth-bfh_top_enc synth-bfh_seq_arb synth-bfh_reorder` on commit `caebe56`,
whose RTL is the committed RTL. The other rows come from one `make synth` on
commit `56906c3`, and the RTL of those units has not changed since. All of them
meet the target. The full top took 225 s. Its estimated period is set by the
path from the park's read pointer of the verification order to the gap table's
lookup result (51 levels), and 8.3 ps behind it by the path from `rst_ni` to
`s_axil_arready_o`, which has 600 ps of port delay at each end.

Under the former settings, which built for the SDC's clock, the design before
the release streams gave +0.9 ps (estimate) and -21.6 ps (static, one
endpoint) on the full top, and an equivalent rewrite of one always block of
the reorder drain moved the reorder's static slack from +148.7 to -18.3 ps.
With the present settings the two forms gave static slacks of +1568.1 and
+1494.2 ps and estimated periods of 1263.8 and 1257.6 ps.

## Place and route

Each unit is placed and routed on its own (`make pnr`, outside CI) by the stock
OpenROAD flow scripts on ASAP7, from one config (`syn/layout/config.mk`) and the
SDC of synthesis (`syn/bfh.sdc`): 333 MHz, separate minimum and maximum delays on
every port, timed at the slow (WC) and fast (BC) corners. `syn/layout/check.py`
fails a run on a missing report or figure, an unrouted net, an open, a router DRC
violation or negative setup or hold slack, and every run ends with the
equivalence check of its routed netlist against the RTL.

The port delays of `syn/bfh.sdc` refer to a virtual clock of the neighbouring
units' registers. From the floorplan on, the layout gives that clock the clock
tree's arrival at the registers as its source latency (the soonest arrival as
the early value), so a port's hold check is that of a path between registers on
one tree, and the report check fails a run where it did not. From placement on,
each corner is timed in a mode of its own (`syn/layout/corner_modes.tcl`), so
that the latency is the tree's arrival at that corner.

The layouts read the platform's own macro abstracts. After macro placement
every macro moves by at most 24 nm so that no M5 track runs through its column
of M4 pins. In front of each pin that lies within the wide-metal spacing
(0.072 um) of an M4 power stripe end, an M4 routing obstruction as tall as the
pin then fills the gap between the pin and the macro's own M4 obstruction,
from 0.059 um behind the macro edge (`syn/layout/macro_pins.tcl`). The macros
keep a 20 um halo, and the reduced reorder is laid out at 25 % utilization.

Units under 40,000 cells are laid out whole, and so are `bfh_ghash`, just above
the limit, `bfh_verdict_buf` and `bfh_deliver`. `bfh_seq_arb`, `bfh_gap_mgr`, `bfh_reorder` and
`bfh_csr` are laid out at the reduced sizes of `syn/layout/bfh_layout_pkg.sv`,
with the full build's record widths, and `bfh_aes_ctr` as one round stage. The
reduced `bfh_seq_arb` has the park with its four register-file macros. The hold
buffers are those that hold repair added and the routed netlist still holds.
Slack is in ps.

| unit | laid out | cells, synthesized / routed | macros | hold buffers | setup WC / BC | hold WC / BC | DRC | unrouted | equivalence |
|---|---|---|---|---|---|---|---|---|---|
| `bfh_rx_parse` | whole | 11,017 / 15,662 | 0 | 0 | +1706.2 / +1752.7 | +69.8 / +30.2 | 0 | 0 | proved |
| `bfh_key_store` | whole | 26,712 / 32,464 | 10 | 546 | +1643.0 / +2009.4 | +74.2 / +11.4 | 0 | 0 | proved |
| `bfh_verdict_buf` | whole | 53,354 / 60,272 | 10 | 11 | +990.7 / +1386.7 | +67.6 / +17.2 | 0 | 0 | proved |
| `bfh_retx_if` | whole | 17,460 / 19,686 | 0 | 0 | +1420.2 / +1619.5 | +83.5 / +38.5 | 0 | 0 | proved |
| `bfh_deliver` | whole | 174,467 / 191,379 | 0 | 23 | +1152.4 / +1475.7 | +64.9 / +29.1 | 0 | 0 | proved |
| `bfh_ghash` | whole | 41,453 / 44,924 | 0 | 0 | +1753.9 / +2072.9 | +63.1 / +28.9 | 0 | 0 | proved |
| `bfh_aes_ctr` | one round stage (`bfh_aes_stage`, round 10) | 9,225 / 10,028 | 0 | 0 | +1645.2 / +2033.3 | +77.1 / +35.8 | 0 | 0 | proved |
| `bfh_seq_arb` | reduced: 8 channels | 36,014 / 40,441 | 4 | 0 | +1133.1 / +1453.9 | +62.3 / +28.5 | 0 | 0 | proved |
| `bfh_gap_mgr` | reduced: 8 channels, 16 gap entries | 26,869 / 30,134 | 0 | 0 | +1317.0 / +1548.1 | +52.8 / +26.5 | 0 | 0 | proved |
| `bfh_reorder` | reduced: 4 channels, 512 cells, 32 markers | 95,084 / 110,368 | 30 | 5,012 | +1344.7 / +1784.9 | +55.0 / +20.7 | 0 | 0 | proved |
| `bfh_csr` | reduced: 8 channels, 16 flow entries | 28,922 / 34,042 | 0 | 0 | +1622.0 / +1704.2 | +73.8 / +33.2 | 0 | 0 | proved |

The rows of `bfh_seq_arb` and `bfh_reorder` come from `make -j2
pnr-bfh_reorder pnr-bfh_seq_arb` on commit `caebe56`, whose RTL is the
committed RTL, with the line-stale periods and the reorder's two-bank free list.
Both passed with their equivalence checks (212 s and 444 s of layout). The
other rows come from one `make -j2 pnr` on commit `56906c3`, on which all 11
runs passed with their equivalence checks, and the RTL of those units has not
changed since. The reduced reorder and deliver are laid out with the four lead
lanes. The reduced reorder's free list banks of 256 cells are flops, so it has
one macro fewer than before.

### Router DRC at the register-file pins

On commit `683d432`, before these settings, `make pnr-bfh_reorder` ended
with 9 router DRC violations, all on M4 at three `fakeregfile_128x64` macros
(the list's `bank1` and `drain_bank0` and the free list). Each macro had one
faulty pin (`wdata_in[5]` twice, `wmask_in[48]` once) whose edge lies 0.024 um
below a VDD stripe. The abstract leaves M4 open from the pins, which reach
0.024 um into the macro, to its M4 obstruction at 0.1 um, and the stripes begin
in that gap at 0.048 um. At each of these pins the router had run a stub
0.084 um into the macro beside the stripe end, 0.024 um from it where its width
asks for 0.072 um (6 spacing violations), and ended it 0.016 um short of the
obstruction (3 end-of-line violations). The verdict buffer passed on the same
commit.

We first closed the whole gap. From one spacing past the pins (0.048 um) it
kept the router from the vias that it sets into the pins, whose M4 reaches
0.035 um into the macro, and two runs of the reduced reorder still had 2,058 and
3,409 violations when we stopped them in detailed routing. From 0.059 um, past
those vias, the reduced reorder passed, but the verdict buffer ended with 3
violations on M5 just outside macro pins (a short at its text RAM, two
end-of-line keep-out faults at the clock pins of a descriptor RAM), where the
vias to the pins now all came down the M5 track outside them. The present
obstruction closes the gap only in front of the pins that lie beside a stripe
end (131 of the 210 signal pins of `fakeregfile_128x64`, 77 of the 208 of
`fakeregfile_64x64`), and both runs pass with it.

### Clock tree and hold buffers of the reduced reorder

On commit `683d432`, before these settings, the reduced reorder's clock tree
was 10 to 12 levels deep on its 564 um die and reached the registers between
515 and 565 ps at WC, with 51 ps of skew, and from 286 ps at BC. With one mode
for both corners the virtual clock of the port delays took one latency for
both, from 286 ps (early, the soonest arrival at BC) to 550 ps (late). Inputs
were then timed at WC against a neighbour clocked 230 to 280 ps before this
unit's registers, and outputs at BC against one clocked 220 to 260 ps after
them. Hold repair added 15,176 buffers after the clock tree and 5,601 after
global routing, 20,777 in all to 51,043 synthesized cells, on paths from the
ports (`store_a_i`, `list_op_i`) and to `lane_beat_o`. The macros were not the
cause: their Liberty files give no clock tree latency, and a macro's read data
arrives 218 ps after its clock. On the same commit with a mode for each corner
the unit added 498 hold buffers, and the verdict buffer 4 where it had added 3,284.

With the four lead lanes and the two-bank free list the reduced reorder's
core is 584 um wide and its tree 14 levels deep, reaching the registers
between 503 and 649 ps at WC after global routing. Its hold repair after global
routing mended the 134 endpoints that missed hold, by at most 34.1 ps, with
its first 534 buffers, and then added 4,478 more while the worst hold slack
that it reported stayed between 3.0 and 23.0 ps, which gives the 5,012 of the
table.

## Verification

| figure | value | make target |
|---|---|---|
| top-level tests, encrypted build | 64 tests, 5 runs on further seeds and the long mode on seed 1, each checked by the reference model, with a self-test of the model; one known failure (`failover_park`) | `make test` |
| top-level tests, clear build | its own test, 58 of the encrypted build's scenarios, the random test on seeds 1, 2, 3 and 7, the long mode on seed 1 and one stored case from a long run | `make test` |
| top-level tests, encrypted build with the platform's RAM macro models | `basic`, `tiny`, `retx`, `keys`, `throughput`, `reorder_full` and `random` on seed 1, each checked by the reference model (test plan, RAM macro build) | `make test` |
| long mode of the random test, seeds 1 to 20 on both builds | 40 of 40 runs pass on commit 8411676 (Long random runs) | `make random-long-all` |
| long mode on seed 1, both builds | 22,332 and 22,381 packets delivered on commit 8411676, PASS | `make top-random_long.1`, `make top-random_long_clear.1` |
| long mode alone in the coverage build, seed 1 on both builds, on the design before the release streams | 95.7 % of lines, 94.4 % of branches, 72 of 87 cover points (its steps run one by one, see the test plan) | `make random-long-coverage SEEDS=1` |
| line coverage of rtl/ under Verilator, both builds, with the random test on seed 1 of each build | 99.7 % (4859 of 4875 lines) | `make coverage` |
| branch coverage of rtl/ under Verilator, both builds | 99.1 % (1595 of 1610 branches) | `make coverage` |
| cover points of the test plan | all hit | `make coverage` |
| protocol models | protocol and key runs with the request frame's range read, 1.84 million states, no error; pipeline runs with the park, the short register, the release streams and one lead lane at four cut sizes, 3.15 million states, no error; 12 minutes in all at a load average between 2 and 15 | `make model` |
| formal, generation check of gap events | proved, unbounded | `make formal` |
| formal, at most once, in order with consecutive tickets, gap table exactly once, with the drain queue's room flag free | bounded, depth 10 (abc bmc3, 163 s with two runs at a time) | `make formal-seq-bounded` |
| formal, invariants of the sequencing core's decision stage, follow-up and short registers, release queue and drain counts (20 checks) | proved, unbounded (k-induction, depth 4, 16 s) | `make formal-seq-pipeline` |
| formal, invariants of the gap table against the channel state, the park's lists, the gap lookups and the steps of the follow-up and short registers | base case passes at depth 4, induction undecided after 15 minutes without the short register and not run to its limit since (Known issues) | `make formal-known` |
| formal, gap manager's table: neighbour links, chain order and first flags per channel, entry counts, free offers | proved, unbounded (k-induction, 9 to 17 s) | `make formal` |
| formal, gap filled or declared lost within 2L + 3 cycles once P + I (2^L - 1) time units have passed since it opened (L the largest `RETRY_LIMIT` seen), registers free and changing, `PEER_WAIT` and `RETRY_INTERVAL` times 2^`RETRY_LIMIT` below 2^29 units, the channel hold free and the cycles in which it holds the declaration not counted, at most 16 of them per gap | proved, unbounded (k-induction, four tasks of 12 s to 1.7 minutes, and a lemma of 8 s) | `make formal` |
| formal, LOST event of a declared gap taken within (2E + 1)(W + 1) + 1 cycles with marker room, and an eviction that the table asks for loaded within 2 (W + 1) + 5, W = 70 the core's event wait at the formal size of four entries | proved, unbounded (k-induction, 8 to 10 s) | `make formal` |
| formal, invariants of the source select's pipeline model | proved, unbounded (k-induction) | `make formal` |
| formal, a ripe low-priority source left untaken in at most two cycles in which it could be granted | proved, unbounded | `make formal` |
| formal, low-priority source granted within A + 6E + 30 cycles with one gap entry (52 cycles), each source alone, the flush and the exhaustion request once for each channel they hold | proved, unbounded (abc pdr, 1 to 34 minutes a task on a loaded machine, the gap event's task the longest) | `make formal` |
| formal, the same bound at the formal size of four gap entries (70 cycles) | undecided on the design before the park, abc pdr without a result after 40 minutes; not run with the park | not run by a target |
| formal, verdict buffer: every report carries its packet's verdict, a failed packet gets no disposition but a drop, and no stream, front slot or store engine shows a beat of a packet without a passed verdict and a delivery or store | bounded, depth 13 at four packet slots and 16 beats, depth 16 at two slots and 8 beats (abc bmc3, 80 s and 82 s) | `make formal-vbuf-bounded`, `make formal-vbuf-small_bounded` |
| formal, verdict buffer: the checks reached, a failed packet dropped before passed ones leave on a stream, the store engine and a front slot (step 7), and a passed packet sent from the slot of a failed one (step 13, two slots) | reached | `make formal-vbuf-cover`, `make formal-vbuf-small_cover` |
| formal, the same verdict buffer checks, unbounded | undecided, abc pdr without a result (Known issues) | `make formal-known` |
| assertions of the verdict buffer's failed-packet checks (`bfh_vbuf_props`), on both builds | checked in the verdict_buf unit test, seeds 1 to 3 | `make unit-verdict_buf` |
| assertions, every verdict source of the select granted within 16 cycles in which it can be granted (`VerdictWait`), and the select's pipeline rules (`bfh_select_props`) | checked in the seq_arb unit test and in every top-level test | `make test` |
| assertions, a channel's declarations held at most 8E + 14C + 10 + 72P cycles with room (5,578), and 8E + 14C + 10 (970) more for each further release that its parked verdicts start, and a loss marker deferred at a gap event out within A + 8E + 14C + 28 cycles of the event's offer (1,004) | checked in the seq_arb unit test and in every top-level test; largest seen in the unit test 440 cycles of hold and 332 of marker wait, seeds 1 to 4 | `make unit-seq_arb`, `make test` |
| assertion, a short step granted within 48 cycles in which its channel is not busy; unit test, a short step decided two cycles after its one-step release's decision when no port verdict is granted between | checked in the seq_arb unit test (short phase, 4 one-step releases beside a restart each seed, longest 4 cycles with a port verdict between, and one detach that reaches a lost gap and defers its loss) and in every top-level test | `make unit-seq_arb`, `make test` |
| mutants | 23 killed, 6 proved equivalent, 2 waived (commit d7c8de9) | `make mutants` |
| equivalence of each routed netlist with its RTL | all 11 layout runs proved, `bfh_seq_arb` and `bfh_reorder` on commit `caebe56` (the committed RTL), the others on commit `56906c3` | `make pnr` |
| gate level, synthesized `bfh_top_enc` from unknown values, top-level test `timing` checked by the reference model | PASS in 322 s, on the netlist of `make synth-bfh_top_enc` on commit `caebe56` (the committed RTL) | `make synth-bfh_top_enc`, `make gates-top` |
| reset of the synthesized `bfh_top_enc` from unknown values | the 11 control outputs low in reset and known for 4,012 cycles after it, `ID` read back correctly, PASS in 5 s, on the same netlist | `make gates-reset` |

The random top-level test turns on every line, server, host, key and reset
impairment at once, with its parameters drawn from the seed. `make test` runs
seeds 1, 2, 3 and 7, and the long mode on seed 1 of each build.

### Long random runs

The long mode (`random_long`) publishes about 23,000 packets per seed in rounds
of drawn load, from sparse traffic to both lines at 25 Gb/s with replies near
5 Gb/s, with repeated key rotations, session resets, flushes, output stalls and
host backpressure spells on top of the short mode's impairments. It ends with a
probe of the reorder's cell count at `LOW_WATER` 1800 (test plan, Long mode). A
run passes only when the reference model finds no fault, no assertion fires and
at least 20,000 packets were delivered.

The table lists `make -j3 random-long-all` on commit 8411676, whose RTL is the
committed RTL. All 40 runs pass. The run time is the wall time of generation
and simulation at three simulations at a time, beside a clean-clone CI run on
the same machine.


| seed | build | packets delivered | run time (s) | result |
|---|---|---|---|---|
| 1 | encrypted | 22,332 | 292 | PASS |
| 1 | clear | 22,381 | 284 | PASS |
| 2 | encrypted | 21,393 | 279 | PASS |
| 2 | clear | 20,670 | 227 | PASS |
| 3 | encrypted | 21,756 | 240 | PASS |
| 3 | clear | 21,869 | 228 | PASS |
| 4 | encrypted | 21,982 | 225 | PASS |
| 4 | clear | 22,176 | 220 | PASS |
| 5 | encrypted | 21,279 | 212 | PASS |
| 5 | clear | 21,210 | 206 | PASS |
| 6 | encrypted | 22,030 | 249 | PASS |
| 6 | clear | 22,049 | 219 | PASS |
| 7 | encrypted | 21,976 | 231 | PASS |
| 7 | clear | 21,936 | 219 | PASS |
| 8 | encrypted | 21,996 | 254 | PASS |
| 8 | clear | 22,079 | 376 | PASS |
| 9 | encrypted | 22,343 | 379 | PASS |
| 9 | clear | 22,221 | 360 | PASS |
| 10 | encrypted | 21,653 | 243 | PASS |
| 10 | clear | 21,648 | 239 | PASS |
| 11 | encrypted | 22,083 | 214 | PASS |
| 11 | clear | 22,017 | 198 | PASS |
| 12 | encrypted | 22,098 | 206 | PASS |
| 12 | clear | 22,325 | 192 | PASS |
| 13 | encrypted | 21,915 | 204 | PASS |
| 13 | clear | 21,987 | 190 | PASS |
| 14 | encrypted | 21,686 | 202 | PASS |
| 14 | clear | 21,779 | 191 | PASS |
| 15 | encrypted | 21,391 | 207 | PASS |
| 15 | clear | 21,379 | 192 | PASS |
| 16 | encrypted | 21,318 | 194 | PASS |
| 16 | clear | 21,440 | 183 | PASS |
| 17 | encrypted | 21,728 | 196 | PASS |
| 17 | clear | 21,758 | 204 | PASS |
| 18 | encrypted | 22,019 | 234 | PASS |
| 18 | clear | 22,123 | 223 | PASS |
| 19 | encrypted | 21,529 | 212 | PASS |
| 19 | clear | 21,772 | 197 | PASS |
| 20 | encrypted | 21,989 | 220 | PASS |
| 20 | clear | 21,745 | 162 | PASS |

## Mutants

`dv/mutants/table.csv` holds 31 deliberate one-line test bugs. Thirty of them
were drawn with `shuf` on a fixed random source across the units by
`dv/mutants/draw.py`, half in control logic. Each row gives the file, the line,
the old and new text and the test that should catch it. `make mutants` applies
each row to a copy of the tree, never to `rtl/`, and runs its test. A row whose
note names an equivalence job runs that proof instead. Rows that did not build
or whose line was gone after later RTL changes have left the table, and new
draws added rows in their place. A row whose line moved verbatim to another file
follows it there.

The last full run (`make mutants` on commit d7c8de9, in `.ci/run`) gave 23 killed,
6 proved equivalent and 2 waived (rows 13 and 32, each with its reason in the
table). Row 26 changes a reset value and is proved equivalent from reset by an
sby miter of both trees. Rows 7 and 27 are proved on their unit with its
unchanged submodules boxed, row 7 at the two-channel size, and row 18 on the
splitter with its skid buffer. The top-level test `verdict_fill` kills row 36,
and `gap_table` kills row 37, which the gap manager's unit test does not. Row
23 left the table when the splitter's input register removed its line, and row
37 was drawn in its place. Rows 9 and 20 left it when the release streams
removed their lines, and rows 38 and 39 were drawn in their place.
Row 40 was not drawn. It is a fault of the RAM wrapper's macro tiling, which
runs only on the build with the RAM macro models, and `tiny_macros` kills it.
The lines of rows 13, 16 and 38, whose texts are no longer unique in their
files, moved with the park and the front stream, and the table follows them to
their new line numbers, as it does the other moved rows. In release 1.1 rows
13, 16, 17, 18, 19 and 31 followed their lines within their files, and row 32
followed its line into `bfh_seq_state.sv` when the channel state left seq_arb.

## Release

Release 1.0 of Balsam-FH passed `.ci/run` on a clean clone, `make model`,
`make synth`, `make pnr` with all 11 layout runs and their equivalence checks,
and `make gates` on the synthesized full top.

Release 1.1 adds to it three release streams per line with a store engine and
dispositions in any order, the verdict buffers' front streams, the drain's four
lead lanes, the sequencing core's park with one-step releases beside the
running release, the round-robin order of loss reports, the request range read
when its frame is built, the gap table's declaration hold, the parser's START
spacing, MAC-error and runt rules, the reply port's `NOT_REPLY` rule, the
reorder's low-water count and the exhaustion request taken at once while no
channel holds cells, and the long mode of the random test. On the committed
RTL of this release we ran:

- `make lint`, `make elab`, `make test` (every top-level run passes but one known
  failure), `make coverage`, `make formal` with every task of the gating
  target, and `make mutants` (22 killed, 6 proved equivalent, 2 waived)
- `make model`, with the park, the short register of one-step releases, the
  release streams, one lead lane and the request frame's range read in the
  models (section Verification)
- `make -j2 pnr` with all 11 layout runs and their equivalence checks, `make
  synth` of the full top and of every unit, and `make gates` (sections
  Synthesis and Place and route)
- the long mode on seeds 1 to 20 of both builds

Release 1.1 still misses targets in the cases listed below, and the
unbounded proofs of the sequencing core are not decided.

Since release 1.1 the reorder keeps a packet handle offered whenever a cell is
unreserved, with two cell fills a cycle from a free list of two banks, and the
line-stale timer of a line that has not carried a channel counts from the start
of the channel's active period. `bfh_seq_arb` and `bfh_reorder` were laid out
again with their equivalence checks, and the full top was synthesized and run
at gate level again (sections Synthesis and Place and route). On commit
8411676, `.ci/run` on a clean clone with an empty HOME passed all six targets,
and the long mode passed on seeds 1 to 20 of both builds (section Long random
runs). `make test` then gained the top-level tests on the build with the RAM
macro models. On commit d7c8de9, `.ci/run` on a clean clone with an empty HOME
passed all six targets in 43 minutes, its `wait_gap` proof taking 9.5 minutes.

## Known issues

None of the issues traced so far is a data corruption or a hang. The failures
of a trial with denser polls of the reorder counters are traced only in part.

- With at most one cell left in the reorder's free list, the one cell in reach
  goes to the packet-handle register, and a line writer that needs its next
  cell waits while stores take each freed cell as it arrives. A stored packet
  of more than one cell can then wait up to a run of store decisions in
  consecutive cycles (at most 256 cycles) before its first cell lands, and a
  peer fill stored that way can miss its target. This happens only while the
  buffer is full, and no test forces it.
- The reference model measures a session reset's jump from the reset
  marker's old `next`, the old `highest` + 1 (specification, Session reset
  and hold-off), rather than from `next` at the decision. A forward restart
  with `s` at least `next + W` but below `highest + 1 + W` while gaps are open
  resets the session as the specification requires, and the model would
  report an error. No test reaches this case.

- The sequencing core parks the verdicts of a channel whose held data is being
  released and runs one release of several steps at a time, with one-step
  releases beside it (architecture, Parked verdicts, One release at
  a time). Every case of `release_overlap` and `release_overlap_clear`
  passes with it, with the figures under Measured results. What remains of the review of the park
  (design review, K3 and K5):
  - A store behind its channel's pending drain (an in-order packet, a fill or
    the first packet after a flush) no longer waits for another channel's
    release: its one step runs from the short register beside it (K3, K12 to
    K16). The step is decided two cycles after its verdict's decision when no
    port verdict takes the cycle between, and it waits for port verdicts
    otherwise, up to 48 cycles in which it can be granted. A fill whose step
    waits that way, or whose grant falls behind a step of the running
    release, can miss the peer-fill target. A one-step release that finds
    the short register holding another channel's step waits for the register
    or the slot, whichever frees first, and a session reset still waits for
    the running release, up to about 250 cycles for a restart over 62 gap
    entries. A flush taken while a channel's short step waits discards the
    stored packet, which the specification allows. No top-level test forces
    these meetings, the seq_arb unit test's short phase measures the steps'
    delays, and no test forces the flush. `release_start` puts a fill behind
    its channel's leaving run right after a reset over 62 entries and passes.
  - The gap table holds the deadline declarations of channels with parked
    verdicts (`gap_hold_o`, K5). The longest hold stated in the specification's Gaps (5,578
    cycles, and 970 more for each further parked verdict that starts a
    release) and the queueing of a deferred loss marker within 1,006 cycles
    of its declaration are derived from the sequencing core's design. Both
    are checked by assertions of seq_arb in every simulation, and no proof
    covers them. The longest case reached is the queue phase of the seq_arb
    unit test, whose holds stay at or below 440 cycles and whose deferred
    markers leave within 332 cycles of their events on seeds 1 to 4, well
    short of the bounds, because its queued releases are short and no port
    verdict or ripe source delays them. At the top level `loss_hold`
    measures one hold behind a release of 41 lost gaps, about 200 cycles. The
    reference model allows both figures only where the ports show a release
    that could have caused the wait (test plan, Loss bound).
- `failover_park` fails on the encrypted build, on two counts. Another
  channel's in-order packets on line B reach 27 cycles net of the latency
  target's allowance (21 to 27 over 74 packets, 20 to 22 outside the reset
  queue) while 29 session resets queue for the release slot and line A
  brings heartbeats of the queued channels. The output is idle for part of
  that wait, so the packet waits before deliver. Source order lets a port
  verdict wait up to three cycles, two more for an overdue park turn, two for
  a ripe low-priority source and two for a deferred start, which together
  exceed the target. Also, line A is never held there. The smallest encrypted
  frame takes 6.2 cycles at the test's 42 Gb/s, and the queue of about 550
  cycles does not keep 64 of them parked, so the full park is reached only on
  the clear build (`failover_park_clear` passes, with line A held 72 cycles,
  52 in a row). The latency miss is not fixed. The build with the RAM macro
  models fails it with the same two errors (`make top-failover_park_macros
  TOP_MACRO_TESTS=failover_park_macros`, not run by `make test`).
- An exhaustion request is taken without a decision when the sequencing core's
  count of held cells, which is two cycles old, shows no channel holding
  cells. A gap that opened in those two cycles is then not declared lost, and
  the reorder raises its next request only after its interval of 1024 cycles.
  A store that finds no cells meanwhile is dropped like a lost copy, as the
  specification allows, so nothing stalls. No test forces the meeting.
- A flush's discard run of a channel whose records wait behind a long backlog
  frees its cells one packet per round of the long lane (60 cells took 5,601
  cycles in a trial of the reorder's unit test). Reading the discard run to its
  end in one turn would take 122 to 191 cycles but lengthens the first-read wait
  of the other long records, so it is not changed.
- `loss_order` passes also on the design that took loss reports lowest entry
  first. No shape of storms tried at the ports starved a higher entry there;
  the proof `gap-report` shows the starvation of the former order and proves
  the present one. On that design with the present testbench, the victim's
  report came 30 cycles after its deadline with the committed storm, 280
  cycles after it with four storm channels opening a gap every 3.3 cycles on
  alternate lines above 40 freed entries, and 30 cycles after it with the
  victim in the last free entry above 63 freed ones. Loss markers then left at
  about one per 7 cycles while both lines were held back, so reports were
  taken as fast as gaps could be declared and freed. On the committed design
  with only the gap table's report pick changed back to the lowest entry, two
  storm channels that restart every 21 packets on one line each, each
  opening 20 gaps of one sequence with a `PEER_WAIT` of 2, gave the victim's
  report 40 cycles after its deadline, as on the committed design. The
  starvation needs declarations that come faster than the table's report
  register is taken, which the ports do not reach.
- `deliver` has a full splitter behind each of its eight front slots, which
  nearly doubled its size (153,889 cells against 79,631, before the four lead
  lanes' sources brought it to 174,467). A first message
  always starts at byte 2 of the text, so a smaller splitter would do.
- The requirements name the message in progress at the output as the latency
  target's only condition. The specification's Targets add one: first messages
  of other packets, lead lane messages and the due turns that were ready before
  the packet's first message leave ahead of it, at most one from each other
  source, which no design with one output avoids when two first messages are
  ready together. The peer-fill row takes the same allowance.
- A line's front stream has four slots. A fifth packet of the line that is
  pooled while the four slots hold first messages that have not left waits for
  a slot, and then its first message follows the message that the slot sent
  before, which the latency target does not allow. It takes a long message at
  the output while a line brings five or more short packets of other channels
  with its three release streams held. The verdict buffer's unit test
  (phase `front_fifth`) holds the four slots' first messages for 40 cycles
  after the fifth's disposition, and the fifth's first beat follows 47 to 50
  cycles after its disposition, 4 cycles after the report that freed its
  slot. The phase checks those 4 cycles of reload, not the target, so it
  passes. No top-level test builds the case. More slots would only move the
  count at which a packet waits, at about 2,800 registers a slot and line
  (its engine and its splitter at deliver), so the design is not changed. The
  specification's Targets do not name this case, and whether it needs a
  condition in the Targets is open.
- The peer-fill target can be missed by a record of an idle channel that is
  released while the four lead lanes hold first packets of other channels that
  have not yet passed to deliver and the short and long lanes are busy. It
  waits in the lead lanes' queue until deliver has taken the whole packet of one
  of them, and those packets wait at the output for the message in progress
  and for their own channels' earlier records before all their messages leave.
  Five fills of idle channels while one long line message holds the output
  are enough when each first packet has several messages. The review of the
  lead lanes (design review, Q24) derives 55 cycles net against 8
  for first packets of six 4-beat messages, and gives the fix that would
  remove it (lead lanes that carry only a first message). The reorder's unit
  test shows the queue (a seventh run released while every lane is held starts
  3 cycles after deliver empties a lead lane), and no top-level test builds
  the case.
- A port of line B takes a cut frame's last beat while the parser may still
  wait for credits on the beat before it, so `tready` can stay low past the
  bound of 4 cycles for the frame's missing blocks while the verdict buffer
  withholds those credits. The specification holds the bound only while output
  backpressure does not reach the line. The parser's unit test checks the bound
  with credits at hand, for cut frames back to back, in pairs and on both ports
  of line B, and `pad_sweep` meets it outside its rounds with a stalled output.
  A trial of the parser's unit test with every credit withheld, which is not
  part of the test, exceeded it. One long run on the clear build of seed 18,
  on the design before the release streams, held `tready` low 9 cycles after a
  truncated frame, and whether that was such a case is not known. No run of
  the present design shows it.
- The model's allowance for a full reorder buffer in the long mode rests on a
  bound of the buffer's use counted from the ports, which missed a full buffer
  once, and on polls of `GAP_FULL` and `REORDER_FULL` every 2000 cycles. Copies
  and losses in the spans it allows are checked more loosely (test plan, Long
  mode). Its slack of 160 cells, the 200 cycles a span lasts and the poll period
  are the model's own figures, because the specification says neither when a
  flushed channel's cells are free again nor how soon a copy is decided. The lag
  of a counter behind its decision is the specification's three cycles
  (Registers). A flushed channel's cells are not free once its records released
  before the flush have left, because its discard run then frees one packet per
  turn of the long lane (Drain in the architecture), which the ports do not
  show. With polls every 100 cycles, clear seed 2 reported ten winner inversions
  and four losses of sequences with good copies outside every span in which
  `REORDER_FULL` grew. In the two traced, `REORDER_FULL` grew 550 and 1400
  cycles after the losing copy's last beat, so either its decision came later
  than the model's 64 cycles of verdict margin, which the specification does not
  bound while releases overlap, or it was dropped without being counted.
- A low-priority event of the sequencing core waits at most A + 4E + 20
  cycles by the derivation, and the assertions in
  every simulation and the proofs check the looser A + 6E + 30 (430 at the
  shipped size, 52 at one gap entry). The bound is proved on the source select
  only with one gap entry (`make formal`). At the formal size of four entries
  it was not decided on the design before the park, and it has not been run
  again. The select's proof model lets two releases interleave, which the core
  does only with a one-step release beside the running one, and it has no
  short register, so the proofs do not cover a short step granted as a
  follow-up step without a decision the cycle before, or granted in its
  first cycle as a request that needs no free channel (architecture, Event
  arbitration). The derivation and the assertions cover them. With the park
  the proof of the gap event's wait (`wait_gap`) takes 18 minutes in the
  clean-clone run of commit 8411676, which took 61 minutes in all beside the
  40 long runs and 21 minutes on commit 951ac96 with the machine to itself.
- The proofs of at most once, order and the gap table of the sequencing core are
  bounded at depth 10. The drain queue's room flag is free in them. We wrote
  strengthening invariants for an unbounded proof (`formal/bfh_seq_fv.sv`).
  Those of the decision stage, the follow-up and short registers, the release
  queue and the drain counts are proved by k-induction (`formal-seq-pipeline`).
  The rest (the gap table against the channel state, the park's lists, the gap
  lookups and the steps of both registers) pass their base case at depth 4.
  Their induction step gave no result in 15 minutes on the core without the
  short register and has not been run to that limit since (`seq-core` in
  `FORMAL_KNOWN`). The properties themselves have not been proved from them. The pipeline proof assumes that a flush request holds its channel
  until it is taken, which the register block's assertion checks in every
  simulation and no proof shows. The core task also assumes that a port never
  offers a packet slot again before its disposition, which no proof of the
  verdict buffer shows yet. The gap manager's own table, its loss bound and its report order are proved
  unbounded at four entries, the loss bound only while `PEER_WAIT` and `RETRY_INTERVAL` times 2 to the power
  `RETRY_LIMIT` stay below 2^29 time units and the time input advances by less
  than 2^24 units a cycle. `REPLY_TIMEOUT` is not part of these proofs.
- The verdict buffer's failed-packet checks are proved only bounded, to
  depth 13 at four packet slots and to depth 16 at two slots, where a passed
  packet leaves from the slot of a failed one at step 13. abc pdr gave no
  result on the report checks after 15 minutes at four slots and 10 minutes
  at two, and on the beat checks after 5 minutes at four slots and 20
  minutes at two (`FORMAL_KNOWN`). The beat checks need invariants over the
  engine lists and the pool, which are linked through the slots, and none
  has been written. The proofs tie a beat to its packet through the engine's
  loaded slot and its disposition in hand, and do not check that the beat's
  data was read from that packet's plaintext. The plaintext banks are cut to
  free data, and `parked_i` is tied low. The checks run in
  simulation only in the verdict_buf unit test, not in the top-level tests.
- The pipeline model has one lead lane instead of four and no front stream,
  and with two channels and two packet slots per line it never reaches the
  lead lane's queue and reaches the pool only with one release stream. Its
  short register serves only channel 0, with run steps, so a one-step release
  that finds the register taken, a port's verdict that leaves it to such a
  head, and a short step that detaches up to the next gap are not reached.
  These are checked by assertions in every simulation and by the unit tests
  of seq_arb, the verdict buffer and the reorder, but by no model.
- The pipeline model runs only at cut sizes (three sequences with two or three
  cells, two sequences for the session reset), where it cannot reach review
  case S1. The seq_arb unit test and `drain_fill` cover S1.
- The protocol model makes one request per gap, and its retries are checked only
  in the key run, on two sequences where no gap splits.
- The reference model's late loss check takes the figures of the specification's section Gaps: 440
  cycles for each report, 566 more to queue a marker behind releases of other
  channels, and the hold of a declaration for its own channel's release (5,578
  cycles and 970 for each further starter). It allows the last two only where
  the ports show a release that could have caused them. It assumes that fewer
  than 153 markers wait. It also assumes that a copy is classified within 64
  cycles of its last input beat and allows a queued marker 64 free output
  cycles, two figures of its own, because the specification gives neither. The
  architecture bounds the wait of the verdict at the head of a port
  (`VerdictWait`) but not of the verdicts queued ahead of it, and the drain
  rules count records ahead rather than cycles, while a record ahead can wait
  for a cell that its verdict buffer has not yet written. The 40 long runs on
  commit 42331da needed at most 20 free cycles. With `LOW_WATER` 16 on the
  stimulus of encrypted seed 8, a marker left after 29 free cycles at the end of
  a wait of 13,600 cycles behind a busy output.
- The same-cycle meetings of a flush and a verdict, of lines A and B at the
  verdict, and of a grace expiry with a key read, a commit or a retire are not
  forced at the top level. `meet_flush` and `meet_timer` sweep the timing across
  the meeting, the unit tests force the gap timer and counter meetings, and the key
  tests accept either outcome for a copy on an edge that the specification gives
  only as a bound.
- Some paths run from port to port through a unit by design: the gap manager's
  neighbour read and free-entry pick, the verdict buffer's report in the cycle its
  verdict arrives and its disposition and plaintext bypasses, and `req_ready` of
  the request path. Each starts from a register in the neighbouring unit. The unit
  layouts budget them with the SDC's port delays, and only the full-top synthesis
  times them whole.
- The layouts of `bfh_seq_arb`, `bfh_gap_mgr`, `bfh_reorder` and `bfh_csr` are of
  reduced sizes, whose tops clear the unused high bits of channel, gap index and
  cell handle fields. The full top is not laid out, and the equivalence check
  covers the layout runs only.
- The layouts read the platform's own macro abstracts, with each macro moved by
  at most 24 nm off the M5 tracks that would run through its pins, M4 routing
  obstructions behind the register-file pins that lie beside stripe ends, a
  20 um halo and, for the reduced reorder, 25 % utilization. Only the router's
  DRC ran, with no KLayout DRC and no LVS. Some macros of the reduced reorder
  stand 0.27 um apart despite the halo, and the halo and the utilization were
  not tried again.
- The reduced reorder's core is 584 um wide at 25 % utilization, and its clock
  tree needs 14 levels to cross it (503 to 649 ps at WC). No smaller die
  was tried. Of its 5,012 hold buffers, 4,478 went in after the endpoints that
  missed hold had been mended, and we have not traced which endpoints they pad.
- The layouts time each corner in a mode of its own only from the global
  placement after pin placement on. Floorplan, macro placement, the placement
  before the pins and pin placement see the slow corner alone.
- Synthesis frees the period at a fixed price of area, so a figure no longer
  follows how much room the clock leaves, but the static figure still moves by
  up to about 190 ps across equivalent RTL forms.
- The equivalence check takes an x of the RTL as don't care where the reference
  names one (a case without a default, a read past the end of an array, and some
  reorder list state), as synthesis does. The gate-level runs use zero delay, and
  the reset run holds the data inputs at 0.
