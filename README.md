# Wicklow-RC

Wicklow-RC is a radiation-tolerant PCI Express root complex written in
SystemVerilog. Eight Gen3 x4 root ports and a host port meet at a nine-port
input-queued cell crossbar scheduled by FSA-M. Every TLP is cut into 64-byte
cells, queued per output and per ordering class at its input, switched and
reassembled before it leaves, so ordering, routing, scheduling and containment
are decided inside the block. It runs on one 384 MHz clock.

```
   link 0..7 (128-bit beats)                 AXI4 subordinate   AXI4 manager
          |                                    (CPU requests)    (DMA, MSI)
   +------v------- wk_root_port x8 ------+   +-------v-------------+-----+
   | wk_dll -> wk_tl_ingress ------------+-->| wk_host_bridge            |
   |   ^                                 |   | wk_cpl_tracker (64 tags)  |
   |   +---- wk_tl_egress <-----------+  |   +--+-------------------^----+
   +----------------------------------|--+      |                   |
              v                       |         v                   |
   +----------------------------------|-----------------------------|----+
   | wk_voq + wk_order x9  512-cell SECDED store, 27 queues per input    |
   |        | weights            ^ grants                                |
   |        +-----> wk_sched ----+  FSA-M, two timeslots deep            |
   |        v cells                                                      |
   |      wk_xbar 9 x 9, two 128-bit lanes per port                      |
   |        v                                                            |
   | wk_reasm x9  128-cell SECDED pool, nine contexts per output         |
   +---------------------------------------------------------------------+
   wk_cfg (configuration space, registers)  wk_contain (errors, containment)
   wk_scrub (SRAM scrubbing, ECC and upset logs)
```

## Features

- Eight root ports with a data link layer each: 12-bit sequence numbers, Ack/Nak
  with coalesced acknowledgements, LCRC and DLLP CRC, flow-control
  initialization and UpdateFC, and an 8 KB SECDED replay buffer with a
  descriptor ring, written as each new TLP goes to the link.
- Ingress checks for malformed, unsupported, poisoned and unexpected TLPs,
  routing through the root ports' windows and bus ranges, message termination
  and INTx, and finite credits sized to the input store.
- A 512-cell SECDED store per input with nine VOQs, each with posted,
  non-posted and completion sub-queues, packing of small TLPs into shared
  cells, and the PCIe ordering rules including relaxed and ID-based ordering.
- Splitting of TLPs above the egress MPS as they enter the input store, each
  piece with its own credit reservation and the original's credits returned
  once.
- The FSA-M scheduler with N = 9, four retention iterations drawn over the
  unmarked ports, a merge with the previous matching by components and a
  heavier-first fill, pipelined over two timeslots with a new matching every
  timeslot, grant revalidation and credit reservation.
- Two-cell grants over two crossbar lanes per port, and reassembly with a
  128-cell SECDED pool per output, store-and-forward release, an MPS check at
  the egress and a credit ledger per link partner.
- An AXI4 host bridge with AXI ID mapping, a 16 KB read buffer and inbound
  read splitting into completions, and a completion tracker with 64 tags, a
  triplicated time base, triplicated expiry stamps, a voted sweeper and a
  departure check that drops a host request whose tag ended while it was
  queued.
- Per-port containment on uncorrectable errors, initialization of every SRAM
  word after reset, background scrubbing of every SRAM, and logging of every
  TMR disagreement.

The specification is in `doc/` (start at `doc/index.rst`). The register layout
for software is `sw/wk_rc_regs.h`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | The design, one module per file, and the file lists (`rtl/wk_rc.f` is the block) |
| `dv/` | Benches (one folder each), bound checkers (`dv/chk`), bus-functional models (`dv/bfm`), reference and Python models (`dv/model`), Murphi models (`dv/murphi`), memory macro models (`dv/macro`) |
| `doc/` | Specification and microarchitecture chapters |
| `syn/` | Elaboration check, synthesis config, constraints and timing scripts |
| `sw/` | Register header |

## Running

The test command, which `.ci/run` calls, is

```
make -j2 lint test elab
```

`make test-<bench>` runs one bench (for the top bench, the subset of passing
tests that CI runs), `make test-<bench>-full` every test of the bench,
`make test-full` every test of every bench, `make link-util` the link
utilization runs, `make sched-perf` the scheduler's performance runs and
`make model` the Murphi models. Bench builds take their C++ optimization from
`VL_OPT` (default `-O1`), except the top and output benches, which build at
`-O0`. `make mutants` runs the
mutants table against the unit benches. `make synth` synthesizes the block with
the stock OpenROAD flow (`FLOW_HOME`) for ASAP7, times it at 384 MHz at the
slow corner with OpenSTA and prints the cell count, the area and the worst
paths grouped by unit. `make synth SYNTH_TOP=wk_sched` synthesizes one unit
alone from the same config and constraints, and `SYNTH_PARAMS="INPUT 8"` sets
its parameters. The tools are Verilator
5.052, slang, Yosys with `read_slang`, Python 3 with NumPy and SciPy, and rumur
for the models.

## Measured results

Each figure names the make target that measured it. Figures not listed have
not been measured.

| Target (requirement) | Measured | Make target |
| --- | --- | --- |
| Scheduler, uniform traffic at 0.9 load, 100,000 timeslots: no input above 512 cells | peak 21 cells | `make sched-perf` |
| Same: mean VOQ occupancy at most 1.5 times the maximum-weight-matching model | 78.27 against 45.27 cells, 1.73 times (missed) | `make sched-perf` |
| Same: matched weight at least 0.9 of the maximum | 0.718 (missed) | `make sched-perf` |
| Scheduler, diagonal traffic at 0.9 load: no input above 512 cells | peak 31 cells | `make sched-perf` |
| Same: mean VOQ occupancy at most 1.5 times the model's | 102.04 against 37.53 cells, 2.72 times (missed) | `make sched-perf` |
| Same: matched weight at least 0.9 of the maximum | 0.854 (missed) | `make sched-perf` |
| Scrubbing: every SRAM word within 2^20 cycles under full traffic | met by the scrubber alone at 75% memory load (scrub bench, test `pacing`); not measured in the block | `make test-scrub` |
| Data link share of the idle latency, 2 cycles from the egress to the link | 2 cycles | `make test-dll` (test `tx_latency`) |
| Idle latency of a 64-byte posted write, 48 cycles or fewer | 37 cycles (met), 2 of them in the data link layer's write-through transmit path | `make latency` |
| Link utilization at least 95% | not measured | `make link-util` |
| 384 MHz at the ASAP7 slow corner | `wk_sched` alone: 54,066 cells, 6,998 um2, worst setup slack +802 ps before placement, no failing path. The whole block and the other units were not synthesized (see the known issues) | `make synth SYNTH_TOP=wk_sched` |

The scheduler figures are measured with one cell per grant, as the targets
are defined. The Murphi models of the Ack/Nak protocol (805,699 states) and of
the replay pipeline (615,781 states, 143 s on two threads) pass under
`make model`.

## Known issues

Each line gives an open problem and its reason.

- The scheduler misses the occupancy and matched-weight targets (uniform 1.73 times the maximum-weight-matching model and 0.718 of its weight, diagonal 2.72 times and 0.854). At nine ports and 0.9 load a VOQ holds about one cell, so the edges that FSA-M keeps and merges are light and are fixed before the fill. Every model variant tried (`make sched-perf SCHED_PERF_VARIANTS=...`), an ideal heaviest-first fill included, stays at or above 1.73 and 2.68.
- The scheduler meets 384 MHz before placement with only 132 ps to spare on the A1 to A3 iteration path and 140 ps on the B0 path, and has not been timed after layout.
- The whole block was not synthesized, so only `wk_sched` has timing figures and no path of the other units has been timed (the departure check from input 8's read register through the tracker's tag state to the crossbar register among them). ABC took about 12 minutes for the 54,000 cells of `wk_sched` on the shared machine, and the block elaborates to about 20 times as much logic. `make pnr` does not exist yet.
- In the top bench, reset_first_access, smoke, enumerate, cpu_cfg, peer, intx_msg, link_faults and continuation_credits pass, and `make latency` passes. Every other top test fails or has not been run on the final RTL, and stays in `dv/top/bench.mk` as a known failure. Failures seen: cpu_mem (the reference model finds no expected write for pieces of CPU writes that the host bridge cut at 512 bytes and the input cut at the MPS, not yet diagnosed between model and RTL), dma (runs to its time-out, not diagnosed), ordering (a CPU read that the model does not expect), timeout (three TLPs do not drain, and a late completion is logged against port 8 rather than port 4) and contain_uncorr (traffic does not drain and a discard count is short), both seen on the RTL before two-cell grants were merged, and fixed_wrap (the FIXED write split below). Not run on the final RTL: reset_mid_traffic, link_down_mid, hot_reset, link_disable_mid, retrain_width, timeout_cfg_credits, timeout_departure, timeout_race, timer_upset_expiry, contain_half_xbar, the contain_peer and contain_cpl tests, peer_table_full, contain_host_read, packed_relaxation, mps_change, mps_split_credits, claim_starvation, credit_stall, host_read_stall, host_r_stall, host_arbitration, host_quota, cpu_read_buffer, seq_wrap_replay, nak_scrub_replay, upset_tmr, ecc_single, ecc_double, random_all, scrub_pass, link_util and link_util_mixed. CI runs only the passing top tests, because each failing one runs for minutes.
- The top bench simulates at about 1,000 cycles per second, so the CI subset of top tests and the top bench's build take most of the CI run, which is well over the ten-minute aim.
- The forwarded peer request table (`wk_peer_table`) passes its own bench but is not connected in the block. Containment answers leaving input p would be held back by the port's blocked state until software releases it, so the blocked state must first be split into its input and output halves. Containment therefore does not answer peer requests already sent to the contained port, and the table's age limit has no register yet.
- A double-bit error in the free list, link or descriptor memory of input 8 leaks the affected cells, because input 8 is never reinitialized.
- Two-cell grants pair only two cells of the same TLP, so alternating short TLPs that each take a cell of their own (20-byte and 36-byte writes) still move one cell per grant and are expected to miss the 95% link target. Link utilization has not been measured.
- Output 8's quotas are counted in credits, not cells: posted, completion and non-posted quotas can together hold 196 cells against the 128-cell pool, so a CPU that stops taking read data can hold back DMA writes.
- The bank write queues of a VOQ store were deepened to three entries for small TLPs that commit while a two-cell grant reads bank 0. The depth comes from a hand analysis of the commit patterns and the voq bench, not from a proof of the worst case.
- If both cells of one grant break the reassembly cell rules, the first one's chain is not recovered until the pool is reinitialized, and a stream of corrupted packed cells on both lanes can outrun the reassembly's discard-record queue. Both are reported as internal errors.
- A root-port VOQ input has a 4-beat skid queue in front of its split logic and the ingress has no back-pressure, so the queue relies on beats arriving no faster than the Gen3 x4 link rate. A sustained stream of one beat per cycle could overflow it.
- A TLP dropped by the egress MPS check is logged as ERR_MALFORMED, which contains the port by default, and is not counted in the discard counters.
- The tag's 2-bit generation can wrap while a timed-out request is still queued in input 8. After four timeouts of the same tag index, the stale request would pass the departure check in place of the tag's current owner.
- A gap of the egress inside a TLP that has started on the link cuts the packet short with a nullified closing beat, and the TLP reaches the partner only in the replay that the partner's Nak or the replay timer starts.
- The receive side of the data link layer gives its verdict 3 cycles after the last packet beat, not the 2 of its latency share, when that beat carries more than 6 bytes (dll bench, test `rx_latency`). The 64-byte posted write of the idle-latency target is not affected.
- The host bridge keeps output 8 busy while the CPU stalls R in the middle of a completion, because its completion path has room for a few beats and not for the largest completion, so posted DMA writes wait behind it.
- The host bridge expects DMA read data in AR order across ARIDs 16 to 23, because completions are built from one queue of read plans. A subordinate that reorders different IDs is not supported.
- An unexpected completion for a host request is logged against port 8, not the root port it came from, because the top level keeps only the host bridge's report.
- A FIXED CPU write burst is split at DW boundaries instead of into maximal runs.
- Two sets of link partner models still exist. The data link bench and the top bench share `wk_lp_phy` and `wk_lp_dll`, but the partner bench tests `wk_phy_model`, `wk_partner_dll` and `wk_endpoint_model` against each other, so that set and `wk_link_pkg` stay until the partner bench is rebuilt on the `wk_lp_*` models.
- `make mutants` is not part of the CI command, because its 30 bench runs take over an hour. In its last run 28 of the 30 mutants were killed and m12 is waived. Switch_out m19 (`purge_q` never set in `wk_tl_egress_rsv`) survives, because no test checks that a contained source's reservations are purged from the egress reservation queue. Tracker m24 is killed only by the bench's cycle watchdog, which an unoptimized build does not reach within the 300-second limit, so it needs `MUTANT_OPT=-O1`. The lines of m01, m06, m13, m16 and m17 have since changed or gone, so those rows leave the table and new draws must be added.
- The prim bench's `lfsr` test needs the default `VL_OPT=-O1`; at `-O0` it passes the 300-second limit.
- The elab check places the 54,699 undefined constants (921,681 bits) that slang leaves on process paths which do not assign a variable, and fails if one reaches anything but a multiplexer data input. That they are never observed at a flop or output is not proven, because a two-copy equivalence check of the flattened block ran out of memory.
- With the hierarchy kept, as the OpenROAD flow reads the design, slang ties every modport output that a unit leaves unassigned to an undefined constant, and flattening lets that constant replace the real driver in another unit (369 nets). `syn/canonicalize.tcl` drops those drivers before flattening in both `make synth` and `make elab`.
- With 256 replay-buffer words at most 239 TLPs can be unacknowledged, so the 2048-outstanding limit is never reached.
- The Murphi replay-pipeline model checks safety and deadlock but no progress property, because rumur's liveness proof over its 600,000 states would take over twenty minutes on two cores.
- Coverage, formal proofs and layout have not been run.
