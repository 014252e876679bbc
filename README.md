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
make -j2 lint test elab mutants formal
```

`make test-<bench>` runs one bench (for the top bench, the subset of passing
tests that CI runs), `make test-<bench>-full` every test of the bench,
`make test-full` every test of every bench, `make link-util` the link
utilization runs, `make sched-perf` the scheduler's performance runs and
`make model` the Murphi models. Bench builds take their C++ optimization from
`VL_OPT` (default `-O1`), except the top and output benches, which build at
`-O0`. `make mutants` applies each row of `dv/mutants/mutants.tsv` to a copy of
the RTL and runs the test that catches it, and `make formal` runs the
SymbiYosys proofs under `dv/formal`. `make coverage` rebuilds the benches with
line and user coverage in a folder of its own and reports the RTL's lines,
branches and cover properties. `make synth` synthesizes the block for ASAP7
with the stock OpenROAD flow (`FLOW_HOME`) unit by unit, each unit from the
same config and constraints, the glue with the units as black boxes, and times
the linked netlists at 384 MHz at the slow corner with OpenSTA, printing the
cell count, the area and the worst paths grouped by unit.
`make synth SYNTH_TOP=wk_sched` synthesizes one unit alone, and
`SYNTH_PARAMS="INPUT 8"` sets its parameters. `make pnr` lays out one unit
(`PNR_TOP`, default `wk_sched`). The tools are Verilator 5.052, slang, Yosys
with `read_slang`, SymbiYosys with yices and bitwuzla, Python 3 with NumPy and
SciPy, and rumur for the models.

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
| Idle latency of a 64-byte posted write, 48 cycles or fewer | 35 cycles (met), 2 of them in the data link layer's write-through transmit path | `make latency` |
| Link utilization at least 95% of the cycles with credits and traffic, every link, full peer-to-peer load | worst link: 16-byte TLPs 91.5% (missed), 32, 64, 76, 128, 140, 268 and 524-byte TLPs 99.8% to 100%, alternating 76 and 16-byte TLPs 96.0%, alternating 20 and 36-byte TLPs 100%, 68-byte TLPs 95.8% | `make link-util` |
| 384 MHz at the ASAP7 slow corner, `wk_sched` alone | worst setup slack +132 ps before placement on the reworked retention, no failing path (54,066 cells, 6,998 um2 and +802 ps before the rework) | `make synth SYNTH_TOP=wk_sched` |
| Same, `wk_voq` for input 8 alone | 210,956 cells, 44,092 um2, worst setup slack +56.6 ps, no failing path, after the grant was decoded per sub-queue and the cells a grant may take were sealed from phase 3 (-689 ps before, -178 ps after the first change) | `make synth SYNTH_TOP=wk_voq SYNTH_PARAMS="INPUT 8"` |
| Same, `wk_voq` for a root-port input alone | worst setup slack -340 ps (missed) before the cells were sealed, not synthesized since | `make synth SYNTH_TOP=wk_voq SYNTH_PARAMS="INPUT 0"` |
| Same, `wk_reasm` for output 8 alone | 91,461 cells, 15,345 um2, worst setup slack +945 ps, no failing path | `make synth SYNTH_TOP=wk_reasm SYNTH_PARAMS="OUTPUT 8"` |
| Same, `wk_host_bridge` alone | 177,226 cells, 30,128 um2, worst setup slack +634 ps, no failing path | `make synth SYNTH_TOP=wk_host_bridge` |
| Same, `wk_cpl_tracker` alone | 47,637 cells, 6,814 um2, worst setup slack +1,091 ps, no failing path | `make synth SYNTH_TOP=wk_cpl_tracker` |
| Same, `wk_xbar` alone | 45,527 cells, 5,111 um2, worst setup slack +1,814 ps, no failing path | `make synth SYNTH_TOP=wk_xbar` |
| Same, `wk_cfg` alone | 29,087 cells, 3,851 um2, worst setup slack +1,344 ps, no failing path | `make synth SYNTH_TOP=wk_cfg` |
| Same, `wk_contain` alone | 27,481 cells, 4,140 um2, worst setup slack +1,518 ps (containment sequencing +1,697 ps, no multicycle path), no failing path | `make synth SYNTH_TOP=wk_contain SYNTH_PARAMS="NUM_DISCARD_SRC 34"` |
| Same, block cut at its units and linked in one timing run | glue (10,653 cells), eight root ports (116,796 cells each, flat), host bridge (220,734), scheduler (83,596), completion tracker (33,169) and containment (27,858) linked: no failing setup path, worst +190.6 ps on the scheduler's A1 to A3 iteration path; the inputs, outputs, crossbar, output 8's quota and scrubber not yet in the run | `make synth` |
| Formal proofs: FIFO order and fill, triplicated register voting, peer table ownership, scheduler grants as revalidated matchings, VOQ free list, posted-first ordering | 8 full proofs pass, the tracker's exactly-once tag ends bounded to 16 cycles pass | `make formal` |
| Mutants: 30 one-line faults, at most two waived | 28 killed, m12 and m19 waived | `make mutants` |
| Coverage: 90% of RTL lines and branches | 96.1% of lines and 96.8% of branches from a partial run (unit benches except switch_out, 4 top tests) | `make coverage` |

The scheduler figures are measured with one cell per grant, as the targets
are defined. With two-cell grants the same runs give a mean occupancy of 22.14
cells (uniform) and 12.28 cells (diagonal), peak 8 cells in both. The synthesis figures are before placement, with a fifth of the clock period
as port delay, and `make synth-units` runs the units alone. The unit rows other
than `wk_voq` were measured on an earlier RTL, and the link utilization figures
before the VOQ's cells were sealed from phase 3. The Murphi models of the Ack/Nak protocol (805,699 states) and of
the replay pipeline (615,781 states, 143 s on two threads) pass under
`make model`.

## Known issues

Each line gives an open problem and its reason.

- The scheduler misses the occupancy and matched-weight targets (uniform 1.73 times the maximum-weight-matching model and 0.718 of its weight, diagonal 2.72 times and 0.854). At nine ports and 0.9 load a VOQ holds about one cell, so the edges that FSA-M keeps and merges are light and are fixed before the fill. Every model variant tried (`make sched-perf SCHED_PERF_VARIANTS=...`), an ideal heaviest-first fill included, stays at or above 1.73 and 2.68.
- Link utilization misses 95% for a stream of 16-byte TLPs (worst link 91.5%, `make link-util`, the same in two measurements). A root-port output's reassembly reader hands the egress one pool cell per timeslot, so a stream of one-beat TLPs keeps the link busy only when cells carry at least 1.71 of them on average, and under this load cells are granted with one or two. The data link layer alone keeps the link 99.9% busy with the same stream (dll bench, test `tx_stream`). Reading a second short cell's first bank word in the pool's idle scrub slot would lift the limit and is not built. Every other size and the three mixes of the budget meet the target.
- `make synth` has not completed. It cuts the block at its units, synthesizes each with the stock flow and times the linked netlists in one OpenSTA run, but the flat and hierarchical mappings of `wk_voq` and `wk_reasm` did not finish on the shared machine (a flat `wk_voq` ran an hour in ABC). The inputs, the outputs, the crossbar, output 8's quota ledger and the scrubber therefore entered the timing run as black boxes, so the paths between the inputs and the scheduler, crossbar and completion tracker (the departure check among them) are untimed. The root-port copies of a unit are timed with the netlist of port 0, so a path that selects a bit by port number is timed on port 0's bit. Hold was not reported.
- `wk_voq` for a root-port input was last synthesized alone before the cells a grant may take were sealed from phase 3, and then missed 384 MHz by 340 ps (`make synth SYNTH_TOP=wk_voq SYNTH_PARAMS="INPUT 0"`). It has not been synthesized since. The sealing lets a TLP open a new cell when its tail cell was within a grant's reach in phase 0 even if no grant came, and an IDO head can wait one timeslot longer, and link utilization has not been measured since that change.
- The scheduler meets 384 MHz before placement with 190.6 ps to spare on the A1 to A3 iteration path in the block run, and has not been timed after layout. `make pnr` exists (one unit, `wk_sched` by default) and has not been run, and the gate-level check from X in Icarus has not been run.
- The root port is synthesized flat in `make synth`. With its submodules kept, the modport outputs that its ingress and egress leave unassigned become undriven output ports, which Yosys reports as 43 second drivers. None is a real driver, and `make synth SYNTH_TOP=wk_root_port` with the hierarchical unit configuration still stops at that check.
- The top bench's tests were run on the final RTL with seed 1. These pass and run in CI: reset_first_access, smoke, enumerate, cpu_cfg, cpu_mem, dma, peer, intx_msg, link_faults, ordering, mps_split_credits, continuation_credits, packed_relaxation, claim_starvation, timeout_race, timer_upset_expiry, retrain_width, reset_mid_traffic, contain_peer_table, contain_peer_sent, contain_cpl_held, fixed_wrap, random_all and seq_wrap_replay, and `make latency` passes. The others stay in `dv/top/bench.mk` as known failures, each for the reason given here. contain_cpl_race passed before and now fails, with seeds 1 and 2, since the containment sequence waits longer before clearing the reassembly and the testbench's setup became shorter: port 1's ingress checker sees a received TLP start while the previous one is still open, which points at a TLP cut off by the link disable of containment and reaching the ingress without its closing beat, and the cause is not yet located. host_arbitration also passed before and now runs for over 17 minutes without ending (eight ports with sixteen 4096-byte DMA reads each while the CPU makes sixteen round trips), which looks like the DMA read stall of host_read_stall and cpu_read_buffer below, and is not yet located. link_down_mid and hot_reset stop on the egress credit ledger checker, which finds data credits consumed against a limit of 0 after the link returns (a fix that keeps the ledger at zero while the link is down fails its own output bench test on the discard count and is not in the RTL), and completions of DMA reads in flight when the port was reset still reach the port after its link returns, because the host bridge's completion generator does not drop them. timeout, timeout_cfg_credits, credit_stall (its port 7 discard counters and error status match the model), contain_peer_half and contain_host_read fail in the reference model, which keeps host requests killed in input 8 and TLPs discarded by containment pending, so the test's wait for idle never ends; contain_peer_half also stops on the egress ledger checker after link down. contain_peer_released fails because containment of port 1 stops in step 3 (CONTAIN_STATUS 00011F33) when a peer read is released at output 1 behind a write waiting at the head of a link that takes no packet. peer_age fails because peer reads that waited for a full forwarded-request table never reach the port after its 32 entries age out, although PEER_AGED and PEER_AGED_LAST are right. peer_table_full fails because only 12 of 64 queued peer reads reach port 1's link, so the table never fills, and the cause was not found. host_read_stall fails because 83 of 192 DMA reads from the root ports never reach AR after AR is released, while the host bridge alone drains the same pattern (host bench, test `in_ar_many`), so the stall lies between the root-port inputs and output 8. cpu_read_buffer fails because, with sixty-four 4096-byte CPU reads of different IDs outstanding, the block stops taking completions from every link after about 42 TLPs each and the test ends at its watchdog. host_r_stall ran 30 minutes on the loaded machine without a result. link_disable_mid fails because input 3's checker sees a cell returned to its free list twice after the link is disabled in mid-traffic (cycle 45,037), and the cause is not yet found (a grant landing in its input's reinitialization cycle, one way to free a cell twice, is fixed and covered by the voq test `reinit_grant`). mps_change fails because the test lowers the MPS with 512-byte writes queued and the reference model expects them delivered, while the specification has the egress drop and count them. timeout_departure, host_quota, contain_uncorr and contain_half_xbar have no result on the final RTL. nak_scrub_replay, upset_tmr, ecc_single, ecc_double and scrub_pass were not run to an end on the final RTL, because they run for one to three million cycles and the loaded machine simulated 150 to 300 cycles a second.
- The top bench simulates at 150 to 3,000 cycles per second depending on the machine's load and builds unoptimized, so its build and its tests take most of the CI run. The test command now also runs `make mutants` (the 30 rows and the eleven unmutated bench builds take about 35 CPU minutes) and `make formal` (nine proofs, about two to three minutes), so CI runs well over the half-hour aim. A `.ci/run` of the final commit on a clean clone with an empty HOME took 48 minutes on this machine beside other simulations. Tests of one bench run up to JOBS at a time and `make test` starts the top bench first. Build options of the top bench were not tried.
- `make coverage` is not part of CI and was run only in part. The CI tests of the unit benches except switch_out and 4 of the top bench's CI tests give 96.1% of RTL lines and 96.8% of branches (Verilator's coverage points, no exclusion), and the cover properties c_two_ports, c_cpl_with_timeout and c_cpl_with_own_timeout were never hit. Its top build and tests would add about an hour to CI, so `COVERAGE_KNOWN_MISS=yes` marks the run as a listed known miss.
- Most cover points of the test plan have no cover property yet, and `c_peer_pair` counts the 56 peer pairs as one point, because Verilator merges the cover properties of a generate loop.
- Not proved formally: the IDO relaxation of the ordering engine (the proof would need the per-hash posted counts), the scheduler's merge and fill stages (a bounded run over three timeslots did not finish within its time bound) and the tracker's bound of timeout plus one sweep (it needs the prescaler's depth). The tracker's exactly-once proof is bounded to 16 cycles. Each proof rests on assumptions stated in the test plan.
- A double-bit error in the free list, link or descriptor memory of input 8 leaks the affected cells and the tag indices of the host requests queued there, because input 8 is never reinitialized. No top-level test covers it.
- A host request whose header beat takes a double-bit error in input 8 is discarded without a departure check, so its tag index stays out of allocation until the next flush of its root port or a reset, because the tag of a corrupted header cannot be read.
- A grant takes the first cell of the unit behind a head with one cell left only when that unit is eligible, its class stays selected and, for a one-cell unit, at most one more unit follows it, so a deep queue of one-cell TLPs moves one cell per grant until three units are left. Ending both units of a deeper queue would need a descriptor load and lose the next timeslot.
- The three-entry bank write queues of a VOQ store are checked by an assertion under a random voq test (`two_cell_pack_random`), not proven for the worst case.
- If both cells of one grant break the reassembly cell rules, the first one's chain is not recovered until the pool is reinitialized, and a stream of corrupted packed cells on both lanes can outrun the reassembly's discard-record queue. Both are reported as internal errors. Since lane 1 can now start a TLP, this is easier to reach than before.
- A root-port VOQ input has a 4-beat skid queue in front of its split logic and the ingress has no back-pressure, so the queue relies on beats arriving no faster than the Gen3 x4 link rate. A sustained stream of one beat per cycle could overflow it. The ingress bench's `back_to_back` test sends TLPs back to back as the data link layer can deliver them.
- The data link layer still cuts a new packet short with a nullified closing beat when the egress leaves a gap inside it. The egress checker asserts that a started TLP never gaps while its port is unblocked, which holds in every output bench test.
- The host bridge sends the DMA reads of one root port at a time. A read from another port waits on AR until every outstanding read has returned its last beat, so R data stays in AR order under a subordinate that reorders IDs, but inbound reads from several ports do not overlap in host memory.
- m12 and m19 of the mutants table are waived as equivalent (m19: a purge of the egress reservation queue only ever finds the need that the same cycle's drop takes, seen in 264 purges of the output bench's containment tests). The other 28 rows are killed in `make mutants`.
- The prim bench's `lfsr` test needs the default `VL_OPT=-O1`; at `-O0` it passes the 300-second limit.
- The elab check places the 75,800 undefined constants (1,561,868 bits) that slang leaves on process paths which do not assign a variable, and fails if one reaches anything but a multiplexer data input. That they are never observed at a flop or output is not proven, because a two-copy equivalence check of the flattened block ran out of memory.
- With the hierarchy kept, as the OpenROAD flow reads the design, slang ties every modport output that a unit leaves unassigned to an undefined constant, and flattening lets that constant replace the real driver in another unit (369 nets). `syn/canonicalize.tcl` drops those drivers before flattening in both `make synth` and `make elab`, and `syn/shared_outputs.py` leaves one driver per bit of the interface arrays that several units drive in part.
- With 256 replay-buffer words at most 239 TLPs can be unacknowledged, so the 2048-outstanding limit is never reached.
- The Murphi replay-pipeline model checks safety and deadlock but no progress property, because rumur's liveness proof over its 600,000 states would take over twenty minutes on two cores.
- No layout has been run.
