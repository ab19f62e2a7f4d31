# Sarissa IP

This repository holds three blocks of the Sarissa IP family for the real-time decoding ASIC of a
superconducting quantum processor, each usable alone with its own top, file lists, documents
and tests: the decoder Sarissa-UFD (top `sar_ufd`, documents in `doc/`), the readout
and feedback sequencer Sarissa-RFS (top `sar_rfs`, documents in `doc/rfs/`) and the
belief-propagation decoder Sarissa-BPD (top `sar_bpd`, documents in `doc/bpd/`). `make ci` runs the
checks of all three, and `.ci/run` installs what they need and calls it. Which tool runs each step,
and their versions, are in `tools/README.rst`.

`make ci` runs every check in one make, the proofs first, each with a time-out of three times its
measured time, and sizes the jobs of each list, build and mutant run to a quarter of the cores. A
mutant's list stops at its first failed case. On a clean clone of commit 2bfbf57 with an empty
HOME, `.ci/run` passed 92 checks, with none failed, in 1,947 s on 8 cores, while an equivalence
run shared the machine for part of that time. Its processes took 11,511 s of CPU time.

# Sarissa-UFD

Sarissa-UFD is a streaming weighted union-find decoder for one check type of a distance-13 rotated
surface code, written in SystemVerilog for ASAP7 at 575 MHz. It takes one round of 84 detection
bits per AXI4-Stream beat, decodes sliding windows of 26 rounds, and sends the correction of the
oldest 13 rounds of each window as a 256-bit record with a 169-bit data-qubit flip mask and the
logical-observable parity. Every window ends within a programmable cycle budget.

```
 s_axis --> sar_ingest --defects--> sar_grow <------> sar_uf <-----+
               ^   |  window          |    ^                         |
         carry |   v                  v    |                         |
               | sar_seq --ctrl--> sar_graph <------ sar_peel -------+
               |   |                                  |
               +-- sar_commit <--- correction edges --+
                   |
 m_axis <----------+               APB <--> sar_csr
```

## Features

- Decoding graph of the d=13 lattice with spacelike, timelike and diagonal hook edges and one
  boundary vertex, generated from coordinates, 8,762 edges per window, 8 edge classes with 4-bit
  weights from an APB shadow table applied at window openings.
- Weighted growth on a 16-bucket radix queue in four lanes that share one 1,024-entry
  boundary-edge store, with lazy expansion, frozen and dormant lists and an active-cluster count.
- Root table of 2,185 records in four SRAM banks, pipelined find with path compression, union by
  size, forwarding of in-flight unions and lowest-lane priority on a shared root.
- Peeling with four search contexts and a stack per context, correction edges streamed to commit.
- Sliding windows of 26 rounds committing 13, carry of artificial defects across the commit line,
  final windows of 1 to 26 rounds, sequence-error handling with a closing record, resync.
- Programmable budget (default 7,000 cycles, minimum 32), failed records with a cause for budget,
  defect store, edge store, peel stack and sequence errors.
- APB4 registers with saturating counters and a 16-bin latency histogram; C header in
  `sw/sar_ufd_regs.h`.

The documents are in `doc/`: the specification, the interface (ports, record and registers), the
microarchitecture, the edge-state unit, the reference model, the verification plan with its cover
points, the formal proofs, the mutants and the design review.

## Running

`make ci` runs every check that CI runs: lint, unit and top-level tests, elaboration, coverage,
formal proofs and mutants. `make lint test elab` is the shorter loop. `make top-perf` runs the
2,000-window performance runs (about 19 minutes). The release checks run outside CI:
`make synth` synthesizes the full design, `make pnr` lays it out at both corners (7 to 18
minutes), `make equiv` proves the synthesized and routed netlists equal to the RTL unit by unit
(42 to 59 minutes), and `make gate-sim` and `make gate-test` simulate the synthesized netlist.
Which tool runs each step, and their versions, are in `tools/README.rst`.

## Release 1.0.3

Synthesis writes two netlists. The flat netlist gives the timing of the full-size design. The
release netlist keeps the eight units as modules with the ports of their RTL, and it is the one
that is laid out, proved and simulated at gate level. The design is past 40,000 cells, so the
equivalence check takes it unit by unit: each unit of a netlist is proved against its own RTL, and
the top against an RTL top whose units are black boxes, so that its wiring is compared at the
units' pins. A proof of the whole flat netlist had ended without an answer. The unit route was
taken over a layout at reduced sizes because it proves the full-size design that is laid out,
and the layout keeps the unit modules and ports, so the routed netlist is proved the same way.

| check | netlist | result | make target |
|---|---|---|---|
| synthesis timing, slow corner, ideal clock | flat | no failing endpoint, worst +44.2 ps | `synth` |
| synthesis timing, slow corner, ideal clock | units kept | no failing endpoint, worst +26.5 ps | `synth` |
| synthesis, layout estimate | flat, units kept | met | `synth` |
| layout: routing, DRC, setup and hold at both corners | units kept | met | `pnr` |
| equivalence, 8 units and the top | units kept, synthesized | proved | `equiv` |
| equivalence, 8 units and the top | units kept, routed | proved | `equiv` |
| from unknown values, control outputs known after reset, 12 records | units kept, synthesized | passes | `gate-sim` |
| top-level test against the model, incidence check, backpressure | units kept, synthesized | passes | `gate-test` |
| gate-level simulation of the routed netlist | routed | not run | none |
| lint, elaboration, unit and top-level tests with the checkers bound, coverage, formal proofs, mutants | RTL | pass in `.ci/run` on a clean clone of commit 2bfbf57 | `ci` |
| 2,000-window runs at 0.1%, 0.3% and 1%, with the checkers bound | RTL | pass | `top-perf` |

Every figure of this section was measured on the RTL of commit 73fc65c, which later commits keep
unchanged. `make equiv` ran end to end with the budget of its make include and proved both
netlists. The logs of all 43 top-level tests, with their cycle counts, and the three performance
runs are identical to those of release 1.0.2.

### Changes in 1.0.3

These changes mend the timing of the root table's commit stage in the RTL of `sar_uf` and are
meant to leave every port value of the unit unchanged in every cycle. The commit stage compared each held root with all
twelve entries of the forwarding buffer, reduced the hits to the decision whether the record was
new, picked the entries and then steered 43 bits into each, so synthesis left 55 (flat) and 44
(units kept) endpoints failing at the ideal clock. Each slot now keeps the buffer entries of its
vertex as a register from its lookup compare and mends them with the compares of its snoop, and
the commit passes each root's entry to the buffer as the held entry or the entry of the previous
winner or loser, so that the placement waits only for two compares with the broadcast. The commit
reads the fields of the picked context that do not steer the union a cycle after the pick, both
union sizes are added from registers, and a free context loads its lane's request in every cycle,
which takes most of the load off the pick and the allocation. The checker of the buffer asserts
that the entries the commit names are exactly those holding its records.

### Changes in 1.0.2

The four growth lanes now share the whole boundary-edge store. Each lane keeps its lists in a
bank of its own, and in release 1.0.1 a lane allocated only from its own quarter and failed the
window as soon as that quarter was empty, while entries were free in the other lanes. Each lane
now counts the free entries that no queued edge has claimed, and the spread passes over a lane
that has none, so that an edge finds no entry only when none of the 1,024 is free. While every
lane has room the edges are dealt as before. The specification gives the store bound below which
no window fails on the store, and the top-level scoreboard and the growth testbench refuse such a
failure.

### Changes in 1.0.1

These changes mend the timing of the release netlist in the RTL of `sar_uf` and keep the value
of every register in every cycle. In release 1.0 the run that keeps the units left 27 endpoints of
`sar_uf` failing at the ideal clock, 26 of them behind the union size of the commit stage and one
behind the read grant of a bank. A unit kept in place must drive every port of its RTL, so
`sar_uf` keeps the size field of the new record in its responses, which neither client reads and
the flat run removes. By the layout estimate, the path from the held root b through its snoop
and the size adder into these response registers had 5.6 ps to spare, and synthesis built the
snoop select and a ripple adder just fast enough for it. At the ideal clock the same logic left
the paths into the buffer records 56.5 ps short. Three changes shorten the paths that were left
with the least margin:

- The commit stage adds the size of root b as held and as broadcast by the previous commit, and
  picks the sum once the snoop is known, so the adder starts from registers.
- A bank gates its read grant with the write-back terms alone, because a picked slot always has a
  request.
- The forwarding buffer reads the start mask of each placement pick off the span that the pick
  has built, with one prefix OR per pick instead of two.

The layout also keeps the nets of unit outputs that copy a source whose complement is another
output of the same unit. The repairs had fed input bit 6 of `u_graph`'s `grow_edge.req_wdata`
from an inverter on bit 13 of `u_grow`'s `edges.req_wdata` in place of bit 6. The netlist was
right, because inside `sar_grow` bit 13 copies bit 5 and bit 6 is its complement, but the proof
of the top takes the units as black boxes and failed. With those nets kept, the routed top is
proved.

## Measured results

| figure | measured | target | make target |
|---|---|---|---|
| windows at 0.1% with no lost round and no budget failure | 2,000 of 2,000 | 2,000 | `top-perf` |
| windows at 0.3% with no lost round and no budget failure | 2,000 of 2,000 | 2,000 | `top-perf` |
| 99.9th-percentile latency at 0.1%, last round beat to record beat | 1,158 cycles | 2,300 cycles | `top-perf` |
| median latency at 0.1% | 570 cycles | none | `top-perf` |
| windows at 1% matching the model or flagged failed | 2,000 of 2,000 | all | `top-perf` |
| failed fraction at 1% (1,469 windows on the edge store, 1,465 of them with an edge-store count above 1,024, and 3 on the budget) | 0.736 | reported | `top-perf` |
| edge-store failures with a store bound of 1,024 or less, in every top-level and performance run | 0 | 0 | `top-perf`, `test` |
| line coverage of the RTL by the top-level tests | 98.6% (2,571 of 2,607) | 90% | `coverage` |
| branch coverage of the RTL by the top-level tests | 98.7% (1,383 of 1,401) | 90% | `coverage` |
| test-plan cover points hit | 31 of 31 | all | `coverage` |
| worst setup slack in synthesis, flat, slow corner, ideal clock before buffering | +44.2 ps (port to `sar_ingest`) | 0 ps or more | `synth` |
| worst setup slack in synthesis, units kept, the same timing | +26.5 ps (`sar_uf` slot to slot) | 0 ps or more | `synth` |
| failing endpoints in synthesis, flat and units kept | 0, 0 | 0 | `synth` |
| worst setup slack into the forwarding buffer of `sar_uf`, flat and units kept, the same timing | +73.2 ps, +80.6 ps | 0 ps or more | `synth` |
| layout estimate of synthesis, flat and units kept | met by 1 ps and 0 ps | met | `synth` |
| cells and area, units kept | 244,948 cells, 49,583 um2 with 110 SRAM macros (16,038 um2) | none | `synth` |
| layout: worst setup slack, WC and BC | +37.2 ps, +497.9 ps | 0 ps or more | `pnr` |
| layout: worst hold slack, WC and BC | +48.2 ps, +14.8 ps | 0 ps or more | `pnr` |
| layout: rst_n setup slack, WC and BC | +131.2 ps, +497.9 ps | 0 ps or more | `pnr` |
| layout: rst_n hold slack, WC and BC | +154.0 ps, +69.7 ps | 0 ps or more | `pnr` |
| layout: ports with a minimum and a maximum delay | 478 of 478 | all | `pnr` |
| layout: router DRC, antenna violations, unrouted nets | 0, 0, 0 | 0 | `pnr` |
| layout: die area, utilization | 129,975 um2, 42.3% | none | `pnr` |
| equivalence proofs passed, synthesized and routed | 9 of 9, 9 of 9 | all | `equiv` |
| gate-level test at 0.3%: windows checked against the model | 12 of 12 | all | `gate-test` |

## Known issues

Each line is a check that fails or was not run, a missed target, a feature not yet built, or a
weakness found by reasoning.

- The layout keeps the nets of only those unit outputs that copy a source whose complement is
  also an output (16 nets). Outputs that copy one source with the same polarity (2,259 bits, most
  of them responses that `sar_uf` and `sar_graph` send to two clients) stay free for the repairs.
  A repair that fed the loads of one of them from a sibling output would fail the proof of the top
  again. None did in this layout or in the trial runs of its placement and repairs.
- Synthesis trades all spare time for area down to its layout estimate, so the slack at the ideal
  clock of a path with high fan-out moves with edits anywhere in the text. In one form of the
  1.0.3 change, 171 endpoints on the paths from the sequencer's phase into `sar_peel`, whose RTL
  did not change and which had none failing before, failed by up to 81.7 ps. The release has no
  failing endpoint and the paths into the forwarding buffer of `sar_uf` keep +73.2 ps and
  +80.6 ps, but an edit of another unit can again push some path below zero.
- The forwarding buffer of `sar_uf` decides whether a record is new from three parts of its root's
  entry. The loser part is set only when a peel update commits in the cycle after a union that
  linked its vertex, which the clients' contract (no unite in PEEL) never produces, so no test
  reaches it: a fault planted there passed the unit and top-level tests. A copy of the unit
  testbench that breaks the contract caught it.
- The restructured commit stage was compared with that of release 1.0.2 by the unchanged logs of
  the top-level and performance runs and by a bounded miter of the two units at the proof sizes
  (18 cycles, run once outside the make targets), not by an unbounded proof.
- Hold slack at the fast corner is +14.8 ps after the layout's hold repair, a thin margin.
- The root-table data proofs (root, merge, flags) are bounded at depth 16 at 8 vertices and
  2 lanes. The depth that covers every hazard cover plus the unite bound of 18 cycles is 32 for
  the partition tasks and 37 for the lifecycle tasks, and two attempts (abc bmc3, then smtbmc
  with bitwuzla, 900 s each) reached only 15 to 17. The stale-root cover is reached at step 14
  only with 2 contexts per lane, which no data task reaches. The compression write queued at an
  abort (step 18) and the claim that races a find below the root (step 19) lie beyond the depth
  and are checked in simulation only. No data task is proved by induction.
- The equivalence proofs take an x of the RTL, such as a read past the end of an array, as any
  value, so what the netlist does there is not checked. A unit input that the unit's netlist never
  reads is tied to zero at the top in both designs of the top's proof, which the unit's own proof
  justifies.
- The proof of `sar_grow` needs its two-step route through a netlist of its own synthesis and
  takes 14 to 25 minutes for each netlist.
- The vertex-port check of the graph checker (a_vtx_stable) holds no case in the top-level tests,
  because in the cases tried the vertex port took every request in its first cycle. It fired when
  a stall and a changed request were planted in a copy of the design.
- The sequencer's system test builds two decoders without the decoder's checkers.
- The routed netlist has not been simulated. The gate-level test runs one seed of 12 windows at
  0.3% in two states, with no failed window, no reset in mid-stream and no register write.
- A window with more than 512 defects always overflows the boundary-edge store during seeding
  first, so a record with cause defect store and the CNT_FAIL_DEFECT counter are never seen at the
  ports. The defect-store overflow logic is exercised only through that path.
- Counter saturation at 0xFFFFFFFF is tested only in the register bench, by preloading a counter,
  because the ports cannot reach it in simulation.
- The round-index wrap at 0xFFFFFFFF is tested in the stream bench (with the expected index
  preloaded) and in the model, not at the top level.
- A record decoded with a stale weight table is caught by the model only when its flips differ
  from every table the model allows at that generation. Records carry no correction edges, so the
  rest is left to the harness's own table check on the monitored correction.
- Mutant m09 is waived: the proof of its equivalence leaves the six partitions of the unreset
  timestamp ages open.
- At 1% noise 73.6% of windows fail and carry no correction, 1,469 of the 2,000 on the
  boundary-edge store. The specification requires 1,465 of these, whose edge-store count exceeds
  the 1,024 entries.
- The store bound is an upper bound, so above it an edge-store failure is accepted without being
  required. It counts the old entry of every kept edge that an expansion finds again until the
  window ends, although the design frees such entries when it walks the kept edges again. The
  first window of the second run of edge_store_lanes has a store bound of 1,053 at its peak step,
  of which 50 are such entries and 1,003 are E + V. The design decodes it, but an edge-store
  failure there would be accepted.
- The store-bound rule is applied by the top-level scoreboard, which the gate-level test shares,
  and by the growth testbench. The model's own record check, which the sequencer's system test
  uses, still accepts an edge-store failure for any window.

# Sarissa-RFS

Sarissa-RFS is the readout and feedback sequencer of one logical qubit, the distance-13 surface-code
patch of 337 qubits that two Sarissa-UFD decoders serve. It plays a stored program that places
pulse events on 16 ports at exact clock cycles, discriminates IQ readout results into measurement
bits, packs the check results of each round into the round beats of the X-type and the Z-type
decoder, keeps the Pauli frame from their records, and branches on measurements and on the frame
with a fixed, short latency. It is usable alone: with the round masters always ready and no
records, every other function works. Its build holds none of the decoder's units.

```
 s_iq --> sar_rfs_disc --results--> sar_rfs_result <--conditions-- sar_rfs_core --> sar_rfs_event --> ev_*
                |                                                  |   ^   (program, timer, cursor)
                +--> sar_rfs_round --> m_syn_x, m_syn_z            |   |
                          ^ ROUND pending                          |   | frame current, invalid
                          +----------------------------------------+   |
 s_rec_x, s_rec_z --> sar_rfs_frame -----------------------------------+      APB <--> sar_rfs_csr
```

## Features

- Program memory of 4,096 instructions of 64 bits (EVENT, WAIT, ROUND, BRANCH, SET, LOOP, SYNC,
  FRAME CLEAR, HALT), one instruction per cycle in straight-line code, two bubbles after a taken
  branch, a 48-bit timer and a time cursor, 8 counter registers, waits with a timeout.
- 16 event ports of 8 entries, each event on its port in exactly its programmed cycle, a late
  check at enqueue, a horizon of 2^14 cycles, flush on an error halt or a stop, draining after HALT.
- Measurement and frame feedback with asap placement: an asap event lands 13 cycles after the IQ
  beat that ends a measurement wait on the taken path, and 7 cycles after the record that makes
  the frame current.
- IQ slave taking one beat per cycle, per-qubit linear discriminator with exact 16 x 16 products
  and a 32-bit threshold in a table of 337 entries, a fixed result latency of 6 cycles.
- Round assembly for both check types with completion or deadline closing, missing checks filled
  from the previous round, rounds formed from data through the X-type incidence or the lattice
  turned by 90 degrees, round indexes per run, a queue of 16 rounds per decoder and overrun
  accounting.
- X and Z Pauli frames from the decoders' records through the turn, rounds covered against rounds
  sent, frame-current and frame-invalid, FRAME CLEAR, read-back over APB.
- APB4 registers, program, group and table windows with their access rules, 12 saturating
  counters, sticky status and an interrupt; C header in `sw/sar_rfs_regs.h`.

The documents are in `doc/rfs/`: the specification, the interface (ports, formats, instruction
encoding, registers and where requests meet), the microarchitecture, the verification plan with
its cover points, the formal proofs, the mutants and the design review.

## Running

`make ci` runs the sequencer's checks with the decoder's. The sequencer's own targets are
`lint-sar_rfs`, `elab-sar_rfs`, `unit-rfs_lattice` (the lattice self-check), `rfs-model-check`
(the model's self-test), `rfs-top-test` (the top-level list against the model, 25 cases),
`rfs-system-test` (the sequencer with two decoders), `rfs-coverage`, `formal-rfs` (the proofs,
and their properties on the top-level list) and `mutants-rfs`. Outside CI, `make rfs-top-perf`
runs the standard round program for 10,000 rounds, `make rfs-system-long` runs longer memory
experiments, `make mutants-proofs-rfs` proves the equal mutants, `make synth-sar_rfs` synthesizes
the block, `make pnr-sar_rfs` lays it out at both corners from the flat netlist (about 8
minutes), `make equiv-sar_rfs` proves the synthesized and routed netlists equal to the RTL, and
`make gate-sim-sar_rfs` and `make gate-test-sar_rfs` simulate the synthesized netlist, or the routed
one with `RFS_GATE_NETLIST=routed`.

## Release 1.0

The sequencer's release netlist is its flat netlist. It is laid out whole, proved flat against the
RTL, and simulated at gate level, synthesized and routed. The release checks below ran on the RTL
of commit 3aec412, which every later commit keeps unchanged, and the layout and proofs were run
again for this release at commit 9335635 with the same results as before.

| check | netlist | result | make target |
|---|---|---|---|
| synthesis timing, slow corner | flat | no failing endpoint | `synth-sar_rfs` |
| layout: routing, DRC, setup and hold at both corners | flat | met | `pnr-sar_rfs` |
| equivalence to the RTL | synthesized, routed | proved, proved | `equiv-sar_rfs` |
| from unknown values, control outputs known after reset, a program of 4 events | synthesized, routed | passes, passes | `gate-sim-sar_rfs` |
| top-level cases against the model | synthesized, routed | 6 of 6, 6 of 6 | `gate-test-sar_rfs` |
| lint, elaboration, lattice bench, model self-test, top-level and system tests, coverage | RTL | pass | `lint`, `elab`, `test`, `rfs-coverage` |
| formal proofs, with the round queues and the cursor distance | RTL | proved, covered, or bounded to the depth stated | `formal-rfs` |
| mutants | RTL | 27 killed, 3 proved equal | `mutants-rfs`, `mutants-proofs-rfs` |

The round queues and the cursor distance are proved by k-induction. Every round that is closed and
not dropped leaves its master once, in order, with its index, its final flag and its bits, and the
split registers of the cursor distance equal the cursor minus the timer in every state. Both proofs
also run as concurrent assertions on the top-level list (`formal-sva-rfs`).

## Measured results

| figure | measured | target | make target |
|---|---|---|---|
| events at their programmed cycle in the standard round program, 10,000 rounds at 575 cycles | 960,000 of 960,000, none late | all, none late | `rfs-top-perf` |
| measurement feedback, IQ beat to the asap event, taken path | 13 cycles | 16 | `rfs-top-test` |
| measurement feedback, path not taken | 11 cycles | 16 | `rfs-top-test` |
| frame feed-forward, record to the asap frame-conditioned event | 7 cycles | 12 | `rfs-top-test` |
| round latency, last check beat to the round beat valid, each type | 7 cycles | 8 | `rfs-top-test`, `rfs-top-perf` |
| round latency of a round from data | 7 cycles | 16 | `rfs-top-test` |
| cycles with s_iq_tready low outside reset | 0 | 0 | `rfs-top-test` |
| logical outcomes of memory experiments at 0.1% and 0.3% matching the sampled errors, both bases | 6 of 6 runs, all checked | all | `rfs-system-test` |
| line coverage of the sequencer's RTL by the top-level list | 97.8% (664 of 679) | 90% | `rfs-coverage` |
| branch coverage | 97.1% (264 of 272) | 90% | `rfs-coverage` |
| test-plan cover points hit | 50 of 50 | all | `rfs-coverage` |
| mutants killed or proved equal | 27 killed, 3 proved equal, none waived | all | `mutants-rfs`, `mutants-proofs-rfs` |
| worst setup slack in synthesis, slow corner, ideal clock before buffering | +41.3 ps (`u_round` round index increment) | 0 ps or more | `synth-sar_rfs` |
| failing endpoints in synthesis | 0 | 0 | `synth-sar_rfs` |
| layout estimate of synthesis | met by 66 ps | met | `synth-sar_rfs` |
| cells and area | 79,273 cells (17,256 registers), 25,924 um2 with 8 SRAM macros (14,791 um2) | none | `synth-sar_rfs` |
| layout: worst setup slack, WC and BC | +47.8 ps, +478.7 ps | 0 ps or more | `pnr-sar_rfs` |
| layout: worst hold slack, WC and BC | +42.1 ps, +24.2 ps | 0 ps or more | `pnr-sar_rfs` |
| layout: rst_n setup slack, WC and BC | +92.8 ps, +478.7 ps | 0 ps or more | `pnr-sar_rfs` |
| layout: rst_n hold slack, WC and BC | +126.3 ps, +51.6 ps | 0 ps or more | `pnr-sar_rfs` |
| layout: ports with a minimum and a maximum delay | 1,595 of 1,595 | all | `pnr-sar_rfs` |
| layout: router DRC, antenna violations, unrouted nets | 0, 0, 0 | 0 | `pnr-sar_rfs` |
| layout: die area, utilization | 76,790 um2 (277.1 um square), 38.3% | none | `pnr-sar_rfs` |
| equivalence of the synthesized and the routed netlist to the RTL, flat | proved, proved | proved | `equiv-sar_rfs` |
| from unknown values, control outputs known after reset, a program of 4 events, both netlists | passes | passes | `gate-sim-sar_rfs` |
| top-level cases against the model on the synthesized and the routed netlist | 6 of 6, 6 of 6 | all | `gate-test-sar_rfs` |

## Known issues

Each line is a check that fails or was not run, a missed target, a feature not yet built, or a
weakness found by reasoning.

- The gate-level test of the sequencer runs six cases of the top-level list, one seed each, with
  no reset in mid-run.
- The ordering invariants of the event-queue proof close only in about 700 s, so `make formal-rfs`
  checks them to depth 7, and the proof of the watched event rests on them. The watched event is
  proved on ports 0 and 1; all 16 ports are covered by the accounting proof. The parity and turn of
  a round from data and the core's stall and late rules are checked in simulation only.
- Counter saturation needs 2^32 - 1 increments and the wait counter's stop at its largest value
  needs a wait of about 2^32 cycles, so neither is reached in simulation. These two lines and the
  package's elaboration-time functions are the uncovered lines of the coverage figure.
- A record taken after a frame clear for rounds sent before the clear makes rounds covered exceed
  rounds sent, and the frame is then not current until the next clear, as the specification
  states. A decoder must be idle when software clears the frame.
- The counts of the frame and the cursor distance wrap after 2^32 rounds and 2^48 cycles, which
  the specification does not model. The proof that the short compares of the cursor distance are
  exact leaves out the states within 2^16 cycles of that wrap.
- The system test uses a phenomenological error model without hook errors, and its final data
  round has no measurement error. In the other basis the run is ended by a final check round.

# Sarissa-BPD

Sarissa-BPD is a streaming belief-propagation decoder for one check type of the [[144,12,12]]
bivariate bicycle code, written in SystemVerilog for ASAP7 at 575 MHz. It takes one round of 72
check measurements per AXI4-Stream beat, decodes sliding windows of 24 rounds with normalized
min-sum on a flooding schedule, memory strengths and relay legs, and sends the correction of the
oldest 12 rounds of each window as a 256-bit record with a 144-bit data-qubit flip mask and 12
observable parities. Every window ends within a programmable cycle budget. The check type is the
parameter `CheckType` of `sar_bpd`, and a logical qubit uses one instance of each type. Its build
holds no unit of the other blocks, only the RAM wrapper.

```
 s_axis --> sar_bpd_ingest --detectors--> sar_bpd_check <--c2v / v2c--> sar_bpd_var
               ^     |  (ring of 36 rounds)      |  (check store)          |  (variable store)
         carry |     v                           v                         v
               +-- sar_bpd_commit <--decisions-- sar_bpd_seq (windows, passes, legs, budget)
                     |
 m_axis <------------+                   APB <--> sar_bpd_csr
```

## Features

- The code's check matrices H_X = [A | B] and H_Z = [B^T | A^T] on the 12 x 6 torus, generated
  from coordinates, with the six data-edge classes as fixed permutations of 72 lanes.
- Spacetime windows of 24 rounds (1 to 24 for a final window) with data and measurement variables,
  13,752 edges in a full window, commit of 12 rounds, carried detectors, final windows, closing
  records on sequence errors, resync.
- Normalized min-sum with 6-bit messages and 10-bit marginals, compressed check states in a check
  store, 72 variable lanes with the memory term, marginals in three store banks that a read and a
  write never share, a full-window pass issued every 72 cycles.
- Relay legs (defaults T0 = 16, T = 8, LEGS = 8) with memory strengths from a 16-entry table picked
  by a hash of position, class, round and leg, convergence tested in the same pass.
- Programmable budget (default 6,400 cycles), failed records with a cause for legs, budget and
  sequence errors.
- APB4 registers with shadow copies of every decoding parameter taken at a window start, 12
  observable masks, saturating counters, histograms of iterations and latency, an interrupt; C
  header in `sw/sar_bpd_regs.h`.

The documents are in `doc/bpd/`: the specification, the interface (ports, beat, record, registers
and where requests meet), the microarchitecture, the verification plan, the formal proofs, the
mutants and the design review.

## Running

`make ci` runs the decoder's checks with those of the other blocks. Its own targets are
`lint-sar_bpd_x` and `lint-sar_bpd_z` (the two check types), `elab-sar_bpd_x`, `elab-sar_bpd_z`,
`unit-bpd_code` (the code's properties from the package), `bpd-model-check` (the model's
self-test), `bpd-top-test` (the top-level list against the model on both check types),
`bpd-system-test` (a decoder of each type in a memory experiment), `bpd-coverage` (each check type
and their merge), `formal-bpd` (the proofs, and their properties on the top-level list) and
`mutants-bpd`. Outside CI, `make bpd-top-perf BPD_SIM=verilator` runs the 2,000-window performance
list on both types (about 25 minutes). The release checks run outside CI for each check type
(suffix `_x` or `_z`): `synth-sar_bpd_x` synthesizes, `pnr-sar_bpd_x` lays out at both corners
(about 23 minutes), `equiv-sar_bpd_x` proves the synthesized and the routed netlist equal to the
RTL (about 10 minutes), and `gate-sim-sar_bpd_x` and `gate-test-sar_bpd_x` simulate the
synthesized netlist, or the routed one with `BPD_GATE_NETLIST=routed`.

## Release 1.0

The decoder's release netlist is the flat netlist of each check type. It has 162,000 cells, and it
is laid out whole, proved flat against the RTL and simulated at gate level, synthesized and
routed, because each of these steps finished on the whole netlist in under half an hour. The
release checks ran on the RTL of commit c1123b1, which later commits keep unchanged.

| check | netlist | result, X and Z | make target |
|---|---|---|---|
| synthesis timing, slow corner, ideal clock before buffering | flat | no failing endpoint; 9 failing endpoints (known issue) | `synth-sar_bpd_x`, `synth-sar_bpd_z` |
| synthesis layout estimate | flat | met, met | `synth-sar_bpd_x`, `synth-sar_bpd_z` |
| layout: routing, DRC, setup and hold at both corners | flat | met, met | `pnr-sar_bpd_x`, `pnr-sar_bpd_z` |
| equivalence to the RTL, with the 519 marked register copies compared | synthesized, routed | proved, proved for each type | `equiv-sar_bpd_x`, `equiv-sar_bpd_z` |
| from unknown values, control outputs known after reset, three runs with hand-worked records | synthesized, routed | passes for each type and netlist | `gate-sim-sar_bpd_x`, `gate-sim-sar_bpd_z` |
| six top-level cases against the model | synthesized, routed | 6 of 6 for each type and netlist | `gate-test-sar_bpd_x`, `gate-test-sar_bpd_z` |
| performance list, 2,000 windows at 0.1%, 0.3% and 1% | RTL | every target met for each type | `bpd-top-perf` |
| lint, elaboration, code bench, model self-test, top-level and system tests, coverage of each type | RTL | pass | `lint`, `elab`, `test`, `bpd-coverage` |
| formal proofs and their properties on the top-level list | RTL | proved or covered | `formal-bpd` |
| mutants | RTL | 28 killed, 2 waived | `mutants-bpd` |

The request for a detection row now comes two cycles ahead of the row, and ingest reads its ring
through a registered pick, so that neither the request nor the start of a window reaches the
36-entry row read. The record age is loaded from a register of its own. These changes keep every
record bit and cycle: the logs of the 21 top-level cases on both check types are identical to
those of the RTL before them, and the performance figures are unchanged.

## Measured results

The figures are of the RTL of commit c1123b1. Coverage, mutants and the memory experiments were
measured by `.ci/run` on a clean clone of commit 281a4bc, which holds that RTL.

| figure | measured | target | make target |
|---|---|---|---|
| pass period of a full window | 72 cycles | 72 cycles | `bpd-top-test` (pass_period) |
| fill, drain and commit per window, last beat to record valid less the passes | 11 cycles | 40 cycles | `bpd-top-test` (exact record cycles) |
| windows at 0.1% with no lost round and no budget failure, X and Z | 2,000 and 2,000 of 2,000 | 2,000 | `bpd-top-perf` |
| windows at 0.3% with no lost round and no budget failure, X and Z | 2,000 and 2,000 of 2,000 | 2,000 | `bpd-top-perf` |
| failed windows at 0.1% with the default legs, X and Z | 0 and 0 of 2,000 | 0 | `bpd-top-perf` |
| failed fraction at 0.3%, X and Z | 0 and 0 | reported | `bpd-top-perf` |
| failed fraction at 1%, X and Z | 0.004 and 0.0135 | reported | `bpd-top-perf` |
| 99.9th-percentile latency at 0.1%, last round beat to record beat, X and Z | 443 and 371 cycles | 2,300 cycles | `bpd-top-perf` |
| 99.9th-percentile latency at 0.3% and at 1%, X | 2,891 and 5,195 cycles | none | `bpd-top-perf` |
| 99.9th-percentile latency at 0.3% and at 1%, Z | 3,251 and 5,195 cycles | none | `bpd-top-perf` |
| windows at 1% matching the model or flagged failed, X and Z | 2,000 and 2,000 of 2,000 | all | `bpd-top-perf` |
| logical outcomes of the memory experiments against the sampled errors | 5 of 5 runs | all | `bpd-system-test` |
| line coverage of the decoder's RTL by the top-level list, X, Z and merged | 100% (951 of 951) each | 90% | `bpd-coverage` |
| branch coverage, X, Z and merged | 100% (457 of 457) each | 90% | `bpd-coverage` |
| test-plan cover points hit, X, Z and merged | 53 of 53 each | all | `bpd-coverage` |
| mutants killed | 28 killed, 2 waived | all killed or proved equal, at most 2 waived | `mutants-bpd` |
| worst setup slack in synthesis, slow corner, ideal clock before buffering, X | +14.4 ps (`u_csr` alpha to the check store's write data) | 0 ps or more | `synth-sar_bpd_x` |
| the same, Z | -85.4 ps (`s_axis_tdata[125]` to `u_ingest.base_q`) | 0 ps or more | `synth-sar_bpd_z` |
| failing endpoints in synthesis, X and Z | 0, 9 | 0 | `synth-sar_bpd_x`, `synth-sar_bpd_z` |
| layout estimate of synthesis, X and Z | met by 5 ps and 9 ps | met | `synth-sar_bpd_x`, `synth-sar_bpd_z` |
| cells and area, X | 162,114 cells (27,495 registers), 32,097 um2 with 135 SRAM macros (10,158 um2) | none | `synth-sar_bpd_x` |
| layout: worst setup slack, WC and BC, X | +63.9 ps, +482.1 ps | 0 ps or more | `pnr-sar_bpd_x` |
| layout: worst setup slack, WC and BC, Z | +154.1 ps, +513.6 ps | 0 ps or more | `pnr-sar_bpd_z` |
| layout: worst hold slack, WC and BC, X | +41.4 ps, +9.4 ps | 0 ps or more | `pnr-sar_bpd_x` |
| layout: worst hold slack, WC and BC, Z | +41.6 ps, +11.9 ps | 0 ps or more | `pnr-sar_bpd_z` |
| layout: rst_n setup and hold slack, WC, X | +76.3 ps, +207.6 ps | 0 ps or more | `pnr-sar_bpd_x` |
| layout: rst_n setup and hold slack, WC, Z | +154.1 ps, +122.1 ps | 0 ps or more | `pnr-sar_bpd_z` |
| layout: rst_n setup and hold slack, BC, X and Z | +482.1 ps and +78.4 ps, +513.6 ps and +59.9 ps | 0 ps or more | `pnr-sar_bpd_x`, `pnr-sar_bpd_z` |
| layout: ports with a minimum and a maximum delay, X and Z | 479 of 479 each | all | `pnr-sar_bpd_x`, `pnr-sar_bpd_z` |
| layout: router DRC, antenna violations, unrouted nets, X and Z | 0, 0, 0 each | 0 | `pnr-sar_bpd_x`, `pnr-sar_bpd_z` |
| layout: die area, utilization, X and Z | 86,813 um2 (294.6 um square), 42.8%; 86,795 um2, 42.6% | none | `pnr-sar_bpd_x`, `pnr-sar_bpd_z` |
| equivalence of the synthesized and the routed netlist to the RTL, X and Z | proved, proved each | proved | `equiv-sar_bpd_x`, `equiv-sar_bpd_z` |
| gate-level simulation from unknown values, both netlists, X and Z | passes | passes | `gate-sim-sar_bpd_x`, `gate-sim-sar_bpd_z` |
| top-level cases against the model, both netlists, X and Z | 6 of 6 each | all | `gate-test-sar_bpd_x`, `gate-test-sar_bpd_z` |

## Known issues

Each line is a check that fails or was not run, a missed target, a feature not yet built, or a
weakness found by reasoning.

- Synthesis of the Z type leaves 9 endpoints failing at the ideal clock before buffering, by up to
  85.4 ps: from the index bits of `s_axis_tdata` through the compare with the expected index into
  the run registers of `u_ingest` (`base_q`, `write_q`, `full_q`). The compare reaches them through
  two nets of fan-out 63 and 78, which the ideal clock times without buffers. The layout estimate
  meets the clock by 9 ps and the layout by 154.1 ps. The ring-read change was the attempt that
  this release made on the decoder's synthesis timing. gatesyn trades all spare time for area down
  to its estimate, so the estimate is met by a few picoseconds on every run and its latest path
  moves between runs.
- Hold slack at the fast corner is +9.4 ps (X) and +11.9 ps (Z) after the layout's hold repair, a
  thin margin. Each type was laid out with one placement seed.
- The routed netlists are checked for the marked registers only, because the layout renames nets;
  the mark reader reads modules, not interfaces or packages.
- Mutants b19 and b27 are waived with a reason each and were not proved equal with a miter.
- The model can tell the STATUS bits RESYNC, RUN, BUSY and PENDING exactly only from four cycles
  after the event that last changed them, so the testbench compares them only then.
- Counter and histogram saturation at 0xFFFFFFFF is not reached in simulation; counts past 2^16
  are reached by the top test long_count.
- The gate-level tests run six cases of the top-level list, one seed each, and the hand-worked
  records of the gate-level testbench are final windows only.
- The whole `.ci/run` has not been timed on a machine of 2 cores. The CPU time of its run on commit
  2bfbf57, 11,511 s with an equivalence run beside it (10,088 s on commit d95c2cb), puts such a run
  at 96 minutes at the least, which is under the 120 minutes that CI allows but not well under it. A run of commit 8e8f6e8 on two cores of this machine, with
  other work beside it, had passed 87 of the 92 checks, none failed, when it was stopped at
  5,308 s. The mutant runs (about half of the CPU time) and the four Verilator coverage builds are
  the largest parts.
- The top-level harnesses of the three blocks repeat their case-runner main and parts of their
  benches, and the gate-level testbenches their APB tasks, which could move into `dv/common`.
