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
- Weighted growth on a 16-bucket radix queue in four lanes over a 1,024-entry boundary-edge store,
  with lazy expansion, frozen and dormant lists and an active-cluster count.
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
2,000-window performance runs (about 25 minutes), `make synth` synthesizes the full design, and
`make pnr` runs the layout flow at both corners (about 25 minutes, release only). Which tool runs each step, and their versions,
are in `tools/README.rst`.

## Measured results

| figure | measured | target | make target |
|---|---|---|---|
| windows at 0.1% with no lost round and no budget failure | 2,000 of 2,000 | 2,000 | `top-perf` |
| windows at 0.3% with no lost round and no budget failure | 2,000 of 2,000 | 2,000 | `top-perf` |
| 99.9th-percentile latency at 0.1%, last round beat to record beat | 1,158 cycles | 2,300 cycles | `top-perf` |
| median latency at 0.1% | 570 cycles | none | `top-perf` |
| windows at 1% matching the model or flagged failed | 2,000 of 2,000 | all | `top-perf` |
| failed fraction at 1% (nearly all on the edge store) | 0.74 | reported | `top-perf` |
| line coverage of the RTL by the top-level tests | 98.5% (2,530 of 2,568) | 90% | `coverage` |
| branch coverage of the RTL by the top-level tests | 98.6% (1,362 of 1,381) | 90% | `coverage` |
| test-plan cover points hit | 31 of 31 | all | `coverage` |
| worst setup slack in synthesis, slow corner, 1,739 ps clock, ideal clock before buffering | -1.1 ps on one endpoint | 0 ps or more | `synth` |
| layout estimate of synthesis at 1,739 ps | met with 17 ps to spare | met | `synth` |
| cells and area | 228,998 cells, 48,038 um2 with 110 SRAM macros (16,038 um2) | none | `synth` |
| layout, slow corner (WC): worst setup slack after routing | +182.8 ps | 0 ps or more | `pnr` |
| layout, fast corner (BC): worst hold slack after routing | +14.0 ps | 0 ps or more | `pnr` |
| layout: router DRC violations, antenna violations | 0, 0 | 0 | `pnr` |
| layout: die area, utilization | 126,073 um2, 42% | none | `pnr` |

## Known issues

Each line is a check that fails or was not run, a missed target, a feature not yet built, or a
weakness found by reasoning.

- `make eqcheck` has not proved the synthesized or the routed netlist equal to the RTL. A run of
  900 s ended without an answer with 2,582 registers unpaired, and a run with the reset named was
  stopped early. The unit-by-unit route was not tried. The synthesized netlist passes
  `make gate-sim` (started from unknown values, every control output known after reset, 12
  records matching hand-computed values).
- Synthesis misses the clock by 1.1 ps on one endpoint (growth spread `head_valid_q` to a lane's
  `insert_count_q`), timed with an ideal clock before buffering, after two rounds of RTL fixes
  that took the design from -429.8 ps. The best synthesis figure was +10.7 ps with no failing
  endpoint; small RTL edits since moved it by about 12 ps. The layout estimate meets the clock
  with 17 ps to spare, and the routed design meets it at both corners.
- The root-table proofs are bounded (depth 14 for the partition checks, 27 and 28 for progress and
  control) at 8 vertices, 2 lanes and a 4-entry forwarding buffer, and the partition checks start
  from zeroed flops. The unite bound of 18 cycles holds only within that depth, and peel-phase
  operations are not reached by the proofs.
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
- At 1% noise 74% of windows fail on the boundary-edge store, as the specification expects for
  a store of 1,024 entries. Those windows carry no correction.
