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
| `sw/bfh_regs.h` | register header for software |
| `tools/README.rst` | the tools behind each make target, with versions |

## Layout

| folder | contents |
|---|---|
| `rtl/` | package, cores, tops and their `.f` file lists |
| `rtl/units/` | one folder of units, one module per file |
| `rtl/common/` | RAM, FIFO and skid buffer wrappers |
| `rtl/gen/` | generator of the one constant table (AES S-box) |
| `dv/unit/` | unit testbenches, each with its file list and seeds |
| `dv/top/`, `dv/gen/` | top-level testbench, reference model and frame generator |
| `model/` | Murphi protocol models |
| `formal/` | formal proofs of the sequencing core |
| `syn/` | synthesis constraints |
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
models (rumur) and `make synth` the synthesis runs, both outside CI.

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
| `model` | the protocol models |
| `synth`, `synth-NAME` | synthesis of the full top and of each unit |

A top-level test listed in `TOP_KNOWN_FAIL` (`dv/top/test.mk`) still runs and
prints its result but does not fail `make test`. The coverage run also runs it
and leaves its data out of the merge, and the report names it.

## Features

Built and tested at the top level:

- Ethernet with an optional VLAN tag, IPv4 and UDP checks, 64-entry flow lookup,
  runt, truncation and MAC error handling with padding of announced packets
- AES-128 and AES-256 GCM at one block per cycle per line, four-lane GHASH, key
  store with two slots per channel, background key load, commit and retire
- hitless key rotation: the first packet verified under the newer slot starts a
  per-channel grace window of `GRACE` time units, after which the older slot is
  invalidated, with grace bits in `KEY_SLOTc` and the expiry in `KEY_GRACEc`
- first verified copy wins, duplicate and stale drops, gaps with peer wait,
  retransmission requests with backoff, pacing, reply timeout and loss declaration
- session reset with hold-off, where the new session's first packet is held and
  released behind the old session's data, so its line never waits
- reorder buffer of 2048 cells with per-channel chains, exhaustion handling at
  `LOW_WATER`, and a per-channel drain with a short and a long lane, so one
  channel's backlog delays only that channel
- message splitting with per-channel tickets across four sources (two lines and
  two drain lanes), framing checks
- AXI4-Lite registers, per-channel 48-bit counters, per-line error counters,
  gap-lost and line-stale interrupts

## Measured results

Figures come from the top-level tests of `make test`, seed 1, on the committed
design. Each row names the make target that measured it.

| target | requirement | measured | make target |
|---|---|---|---|
| throughput | both lines at 25 Gb/s of back-to-back 128-byte frames while replies arrive at 5 Gb/s, nothing dropped | 24.88 and 24.84 Gb/s on lines A and B, 4.70 Gb/s of replies, no MAC FIFO overflow, high-water 16, 208 and 96 bytes of 2048 | `make top-throughput` |
| latency | at most 24 cycles from the last input beat to the first message beat | minimum 16, maximum 21 over 811 in-order packets (21 with seed 3, 21 with a 100-cycle server delay, 22 with a 40 us server delay); 91 for a short packet behind a 1400-byte packet of another channel (known issue) | `make top-throughput`, `make top-throughput.3`, `make top-throughput_short`, `make top-throughput_round_trip`, `make top-latency_mixed` |
| peer fill | within 8 cycles of the fill's verdict | 3 to 4 cycles by the port-side method of the specification, 5 while another channel drains a 40 us backlog, 2 right after another channel released 400 packets | `make top-throughput`, `make top-timing`, `make top-drain_backlog`, `make top-drain_queue` |
| retransmission request | within 32 cycles of the wait timer expiring | at most 24 cycles, counted from the last input beat of the gap-opening copy plus the peer wait, so the verdict latency is included | `make top-timing` |
| reorder storage | packets above a gap held for a 40 us round trip at full line rate without stalling other channels | one channel at 15 of 16 line slots with a 40 us server delay: backlog peak 865 of 2048 cells, other channels' latency 16 to 21 cycles, no MAC FIFO overflow | `make top-drain_backlog` |

The loss model of the throughput test drops bursts of 11 sequences on both lines,
one burst every 66 sequences, with a server delay of 1500 cycles. Messages are 2 to
4 per packet and at most 32 bytes each, so at most two output beats each. The
backlog peak is counted from the ports: packets of the busy channel whose first
good copy had arrived and that had not left the output, one cell per 64 bytes of
text.

Further top-level figures:

| figure | value | make target |
|---|---|---|
| latency of other channels while a session reset releases a 400-packet backlog | 17 to 22 cycles over 370 packets | `make top-drain_reset` |
| latency of another channel during reorder exhaustion | 13 to 22 cycles over 211 packets, no line held back | `make top-reorder_low_water` |
| latency of another channel with the reorder buffer full | 13 to 21 cycles over 238 packets | `make top-reorder_full` |
| loss declaration for retry limits 0, 1, 3 and 5 | 440, 830, 1280 and 1990 cycles after the last input beat above the gap, against 400, 800, 1250 and 1960 cycles of programmed bound | `make top-loss_bound` |
| request pacing under request-port backpressure, `REQ_PACING` 150 | at least 152 cycles between first beats taken | `make top-req_pacing` |

Unit figures:

| figure | value | make target |
|---|---|---|
| parser input rate, back-to-back 128-byte frames | 1.000 beat per cycle on each build | `make unit-rx_parse` |
| AES and GHASH rate | 1.000 record per cycle | `make unit-aes_ghash` |
| last input beat to verdict, 128-byte frame | 12 to 15 cycles (budget 15) | latency probe, `make -f Makefile -f dv/lat/lat.mk lat-throughput` |
| key load, commit to slot valid | 143 cycles (AES-128), 158 to 159 (AES-256) | `make unit-key_store` |
| request accepted to first request beat | 2 cycles | `make unit-retx_if` |
| release to first beat of a short run while another channel drains 300 packets | 2 cycles | `make unit-reorder` |
| wait of another channel's verdict while a release with due gap events runs | at most 1 cycle | `make unit-seq_arb` |

## Synthesis

Synthesis at the ASAP7 slow corner and 333 MHz, with the RAMs as macros (`make
synth`, outside CI), on the committed design. The estimate is the layout-aware
slack and the static figure is the slack before repair, both in ps. Each unit runs
alone with the port delays of `syn/bfh.sdc`.

| run | cells | registers | macros | estimate | static |
|---|---|---|---|---|---|
| `bfh_top_enc` | 780,739 | 117,809 | 82 | +3.4 | -104.4 (44 endpoints) |
| `bfh_rx_parse` | 11,138 | 1,383 | 0 | +738.8 | +769.6 |
| `bfh_key_store` | 25,236 | 5,252 | 10 | +632.7 | +504.0 |
| `bfh_aes_ctr` | 127,938 | 8,203 | 0 | +581.5 | +294.2 |
| `bfh_ghash` | 41,515 | 3,665 | 0 | +60.5 | +234.2 |
| `bfh_verdict_buf` | 11,038 | 2,789 | 7 | +378.8 | +211.8 |
| `bfh_seq_arb` | 62,264 | 14,121 | 0 | +7.7 | +167.3 |
| `bfh_gap_mgr` | 96,737 | 15,786 | 0 | +2.9 | +133.7 |
| `bfh_retx_if` | 16,974 | 3,895 | 0 | +449.9 | +245.7 |
| `bfh_reorder` | 85,783 | 19,949 | 58 | +75.1 | +135.6 |
| `bfh_deliver` | 25,711 | 5,411 | 0 | +31.3 | +234.7 |
| `bfh_csr` | 87,007 | 20,956 | 0 | +314.4 | +386.1 |

## Verification

| figure | value | make target |
|---|---|---|
| top-level tests | 44 tests of the encrypted build, one of the clear build and 5 runs on further seeds, each checked by the reference model, with a self-test of the model; one known failure | `make test` |
| line coverage of rtl/ under Verilator | 99.6 % (3677 of 3690 lines) | `make coverage` |
| branch coverage of rtl/ under Verilator | 99.1 % (1165 of 1176 branches) | `make coverage` |
| cover points of the test plan | all hit | `make coverage` |
| protocol models | protocol and key runs, 2.29 million states, no error; pipeline runs with and without session reset at cut sizes, 0.93 million states, no error | `make model` |
| formal, generation check of gap events | proved, unbounded | `make formal` |
| formal, at most once, in order with consecutive tickets, gap table exactly once | bounded, depth 10 | `make formal` |
| formal, gap declared lost within its bound | bounded, depth 14 (age limits up to 11 cycles) | `make formal` |
| formal, low-priority source granted within 70 cycles at the formal size | undecided, abc pdr at frame 37 after an hour | `make formal-known` |
| mutants | 22 killed, 6 proved equivalent, 2 waived | `make mutants` |

The random top-level test turns on every line, server, host, key and reset
impairment at once, with its parameters drawn from the seed. `make test` runs
seeds 1, 2, 3 and 7.

## Mutants

`dv/mutants/table.csv` holds 30 deliberate one-line test bugs, drawn with `shuf`
on a fixed random source across the units by `dv/mutants/draw.py`, half in control
logic. Each row gives the file, the line, the old and new text and the test that
should catch it. `make mutants` applies each row to a copy of the tree, never to
`rtl/`, and runs its test. A row whose note names an equivalence job runs that
proof instead. Rows that did not build or whose line was gone after later RTL
changes have left the table, and new draws added rows in their place. A row whose
line moved verbatim to another file follows it there.

The last full run (`make mutants`, 6 minutes with four jobs) gave 22 killed, 6
proved equivalent and 2 waived (rows 13 and 32, each with its reason in the table).
Row 26 changes a reset value and is proved equivalent from reset by an sby miter of
both trees. Rows 7 and 27 are proved on their unit with its unchanged submodules
boxed, row 7 at the two-channel size. The top-level test `verdict_fill` kills row
36.

## Known issues

- The `latency_mixed` top-level test fails. A line's plaintext leaves in arrival
  order, so a short in-order packet right behind a 1400-byte packet of another
  channel on the same line leaves 88 to 91 cycles after its last input beat,
  against the 24-cycle target. Meeting it needs a second release stream per line.
  The test stays in and is reported as a known failure.
- While releases of held data on two channels overlap, they take every decision
  slot of the sequencing core until the first ends (up to four cycles per gap
  released), and the latency and peer-fill targets do not hold then. The
  specification's Targets state this condition, and no test measures the overlap.
- The peer-fill target is met for a fill of a channel whose earlier records had
  left the output. The specification's Targets give the conditions.
- Synthesis misses 333 MHz in the static figure of the full top (-104.4 ps at
  44 endpoints). The worst path runs in the reorder's drain from the pushed item
  to the marker link RAM, and the sequencing core misses by 8.6 ps. Both meet in
  their units alone. The drain path moved by more than 250 ps in the unit between
  runs of equivalent forms of the list stage, so it is sensitive to mapping. The
  layout-aware estimates of the full top (+3.4 ps), `bfh_gap_mgr` (+2.9 ps) and
  `bfh_seq_arb` (+7.7 ps) leave little margin. For `bfh_gap_mgr` the limiting
  path is the same-cycle gap lookup from input to output.
- The reorder's low-water check counts unallocated cells, which runs ahead of the
  reservation count by the cells of decided stores not yet written.
- A low-priority event of the sequencing core waits at most A + 6E + 30 cycles
  (430 at the shipped size, 70 at the formal size), counting cycles with marker
  room. Assertions check it in every simulation, and its proof (`make
  formal-known`) is undecided.
- The proofs of at most once, order and the gap table are bounded at depth 10, and
  the loss bound at depth 14 for age limits up to 11 cycles. abc pdr reached frame
  8 after 11 minutes and frame 11 after 24 minutes of solver time without a result.
- The pipeline model runs only at cut sizes (three sequences, two cells), where it
  cannot reach review case S1. The seq_arb unit test and `drain_fill` cover S1. The
  protocol model run took 762 s under heavy load, over the five-minute aim, with
  the same state count as its 131 s run on a quiet machine.
- The reference model's late loss check assumes that a copy is classified within
  64 cycles of its last input beat and that fewer than 177 markers wait. It allows
  a due marker 64 free output cycles, a figure of its own, because the
  specification gives none for the marker's beat.
- The same-cycle meetings of a flush and a verdict, of lines A and B at the
  verdict, and of a grace expiry with a key read, a commit or a retire are not
  forced at the top level. `meet_flush` and `meet_timer` sweep the timing across
  the meeting, the unit tests force the gap timer and counter meetings, and the key
  tests accept either outcome for a copy on an edge that the specification gives
  only as a bound.
- The coverage run builds the encrypted testbench alone and runs the top-level
  tests on seed 1, so the random test and the clear build's own lines are not
  counted.
- The specification accepts a frame on the reply port that is not a reply but
  matches a flow as line B data. Whether that is wanted is open.
- Place and route (`make pnr`), the equivalence check of routed netlists and the
  gate-level runs have not been built. The full top (about 781,000 cells) is above
  the 40,000-cell limit for one run, so it is planned unit by unit from one
  configuration and SDC.
