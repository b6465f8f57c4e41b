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
make lint test elab
```

It needs Python 3 with the packages pinned in `dv/requirements.txt`, Verilator,
slang, the simulator and the synthesis tool named in `tools/README.rst`. `.ci/run`
installs the Python packages into `build/venv` and runs the same command.
`make model` runs the protocol models (rumur, outside CI).

| target | what it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on both tops, waivers with reasons in `rtl/lint_waivers.vlt` |
| `test` | every unit test on its seeds, then every top-level test |
| `elab` | elaboration of both tops, refusing latches, loops and undriven or multiply driven nets |
| `unit-NAME`, `top-NAME` | one test |
| `model` | the protocol models |

## Features

Built and tested at the top level:

- Ethernet with an optional VLAN tag, IPv4 and UDP checks, 64-entry flow lookup,
  runt, truncation and MAC error handling with padding of announced packets
- AES-128 and AES-256 GCM at one block per cycle per line, four-lane GHASH, key
  store with two slots per channel, background key load, commit and retire
- first verified copy wins, duplicate and stale drops, gaps with peer wait,
  retransmission requests with backoff and loss declaration
- reorder buffer of 2048 cells with per-channel chains, release runs and markers
- message splitting with per-channel tickets across three sources
- AXI4-Lite registers, per-channel 48-bit counters, per-line error counters,
  gap-lost and line-stale interrupts

## Measured results

Figures come from the top-level tests of `make test`, seed 1, on the committed
design. Each row names the make target that measured it.

| target | requirement | measured | make target |
|---|---|---|---|
| throughput | both lines at 25 Gb/s of back-to-back 128-byte frames while replies arrive at 5 Gb/s, nothing dropped | 24.88 and 24.84 Gb/s on lines A and B, 4.70 Gb/s of replies, no MAC FIFO overflow, high-water 16, 208 and 96 bytes of 2048 | `make top-throughput` |
| latency | at most 24 cycles from the last input beat to the first message beat | minimum 16, maximum 21 over 811 in-order packets (21 with seed 3, 21 with a 100-cycle server delay) | `make top-throughput`, `make top-throughput.3`, `make top-throughput_short` |
| peer fill | within 8 cycles of the fill's verdict | 3 to 4 cycles by the port-side method of the specification; 4 to 5 cycles from the internal verdict, and 8 when a line A event of the same channel is decided in the same cycle | `make top-timing`, and the latency probe `make -f Makefile -f dv/lat/lat.mk lat-timing` |
| retransmission request | within 32 cycles of the wait timer expiring | at most 24 cycles, counted from the last input beat of the gap-opening copy plus the peer wait, so the verdict latency is included | `make top-timing` |

The loss model of the throughput test drops bursts of 11 sequences on both lines,
one burst every 66 sequences, with a server delay of 1500 cycles. Messages are 2 to
4 per packet and at most 32 bytes each, so at most two output beats each.

Unit figures:

| figure | value | make target |
|---|---|---|
| parser input rate, back-to-back 128-byte frames | 1.000 beat per cycle on each build | `make unit-rx_parse` |
| AES and GHASH rate | 1.000 record per cycle | `make unit-aes_ghash` |
| last input beat to verdict, 128-byte frame | 12 to 15 cycles (budget 15) | latency probe, `make -f Makefile -f dv/lat/lat.mk lat-throughput` |
| key load, commit to slot valid | 143 cycles (AES-128), 159 (AES-256) | `make unit-key_store` |
| request accepted to first request beat | 2 cycles | `make unit-retx_if` |

Synthesis of `bfh_top_enc` at the ASAP7 slow corner and 333 MHz, with the RAMs as
76 macros (`make synth`, outside CI): about 750,000 cells, 105,700 registers and
76 macros. The layout-aware slack estimate is +6.7 ps. The static slack before
repair is -22.4 ps at one endpoint (see known issues).

Verification figures:

| figure | value | make target |
|---|---|---|
| line coverage of rtl/ under Verilator | 99.4 % (3213 of 3232 lines) | `make coverage` |
| branch coverage of rtl/ under Verilator | 98.9 % (1015 of 1026 branches) | `make coverage` |
| cover points of the test plan | 78 at the top level, all hit; 2 of the sequencing properties' covers in the seq_arb unit test not hit | `make coverage` |
| protocol models | three runs, 3.3 million states in all, no error | `make model` |
| formal, generation check of gap events | proved, unbounded | `make formal` |
| formal, at most once, in order with consecutive tickets, gap table exactly once | bounded, depth 10 | `make formal` |
| formal, gap declared lost within its bound | bounded, depth 14 | `make formal` |
| formal, gap event taken within 28 cycles | fails at step 37 (known issue) | `make formal-known` |

## Mutants

`dv/mutants/table.csv` holds 30 deliberate one-line test bugs, drawn with `shuf`
on a fixed random source across the units by `dv/mutants/draw.py`, half in control
logic. Each row gives the file, the line, the old and new text and the test that
should catch it. `make mutants` applies each row to a copy of the tree, never to
`rtl/`, and runs its test. A row whose note names an equivalence job runs that eqy
proof instead. Rows that did not build or whose line was gone after later RTL
changes have left the table, and new draws added rows in their place.

The last full run (`make mutants`, 13 minutes on two cores) gave 20 killed, 4
proved equivalent and 2 waived (rows 13 and 32, each with its reason in the
table). Since then a reset check of the reorder slot schedule kills row 35. Rows 26
and 36 survive and the proof of row 27 runs past its time limit, so the target
fails (see known issues).

## Known issues

- The `drain_queue` top-level test fails. Released runs of all channels share one
  drain queue, so a channel that closes a gap right after another channel released
  a long backlog waits for that whole backlog (1289 cycles for 400 held one-cell
  packets). Per-channel drain queues would fix it. The test stays in and is
  reported as a known failure.
- After a session reset the new packet is delivered directly behind the released
  backlog, so its verdict buffer waits until that backlog has left.
- The key rotation grace window is not built. Old slots are retired by the host.
- The peer-fill figure with a same-channel line A event in the same cycle is 8
  cycles, exactly at the target, with no margin.
- The reorder's low-water check counts unallocated cells, which runs ahead of the
  reservation count by the cells of decided stores not yet written.
- A gap event can still wait 28 cycles or more in `bfh_seq_arb` (`make
  formal-known`). Each low-priority source ages on its own and holds the verdicts
  back after 16 cycles, but follow-up chains of events already taken go first. The
  longer bound that this gives has not been proved.
- The proofs of at most once, order and the gap table are bounded at depth 10, and
  the loss bound at depth 14. Unbounded runs did not converge.
- The static timing of the top misses 333 MHz before repair by 22.4 ps on one
  path, from the delivery splitter's state through the verdict buffer's head logic
  to its disposition FIFO count. The layout-aware estimate is met (+6.7 ps). Two
  rounds of RTL pipelining closed the reorder, gap manager and sequencing paths
  (from -536.9 ps, -95.1 ps and -166.3 ps standalone), and this is the best
  figure so far.
- `make mutants` fails. Row 26 (reset value of `read_time_q` in `bfh_seq_stale`)
  is equivalent from reset only and needs a proof that starts from reset. Row 36
  (line A's parser reading line B's beat credit in `bfh_core`) survives because no
  test fills one line's verdict buffer while the other line is idle. The eqy job
  of row 27 runs past its 600-second limit.
- `make coverage` fails. The known-failing top-level test drops its data, the
  covers `cover_release_loss` and `cover_table_gap` of the sequencing properties
  are not hit by the seq_arb unit test, and that test fails on seed 2 under
  Verilator: its model counts a lost gap entry as free before the design frees it,
  and it reports a parked verdict with 60 of 64 entries in use. The same seeds pass
  in the simulator.
- `make coverage`, `make formal` and `make mutants` are not yet part of CI.
- Place and route (`make pnr`) and the equivalence check of routed netlists have
  not been built. The full top (750,000 cells) is above the 40,000-cell limit for
  one run, so it is planned unit by unit from one configuration and SDC.
