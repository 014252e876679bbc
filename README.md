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
   |      wk_xbar 9 x 9, 128-bit                                         |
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
  descriptor ring.
- Ingress checks for malformed, unsupported, poisoned and unexpected TLPs,
  routing through the root ports' windows and bus ranges, message termination
  and INTx, and finite credits sized to the input store.
- A 512-cell SECDED store per input with nine VOQs, each with posted,
  non-posted and completion sub-queues, packing of small TLPs into shared
  cells, and the PCIe ordering rules including relaxed and ID-based ordering.
- The FSA-M scheduler with N = 9, four retention iterations and merging with
  the previous matching, pipelined over two timeslots with a new matching every
  timeslot, grant revalidation and credit reservation.
- Splitting of TLPs above the egress MPS as they enter the input store, each
  piece with its own credit reservation, and reassembly with a 128-cell SECDED
  pool per output, store-and-forward release, an MPS check at the egress and a
  credit ledger per link partner.
- An AXI4 host bridge with AXI ID mapping, a 16 KB read buffer and inbound
  read splitting into completions, and a completion tracker with 64 tags, a
  triplicated time base, triplicated expiry stamps and a voted sweeper.
- Per-port containment on uncorrectable errors, background scrubbing of every
  SRAM, and logging of every TMR disagreement.

The specification is in `doc/` (start at `doc/index.rst`). The register layout
for software is `sw/wk_rc_regs.h`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | The design, one module per file, and the file lists (`rtl/wk_rc.f` is the block) |
| `dv/` | Benches (one folder each), bound checkers (`dv/chk`), bus-functional models (`dv/bfm`), reference and Python models (`dv/model`), Murphi models (`dv/murphi`), memory macro models (`dv/macro`) |
| `doc/` | Specification and microarchitecture chapters |
| `syn/` | Elaboration check |
| `sw/` | Register header |

## Running

The test command, which `.ci/run` calls, is

```
make -j2 lint test elab
```

`make test-<bench>` runs one bench, `make sched-perf` the scheduler's
performance runs and `make model` the Murphi models. The tools are Verilator
5.052, slang, Yosys with `read_slang`, Python 3 with NumPy and SciPy, and rumur
for the models.

## Measured results

Each figure names the make target that measured it. Figures not listed have
not been measured yet.

| Target (requirement) | Measured | Make target |
| --- | --- | --- |
| Scheduler, uniform traffic at 0.9 load, 100,000 timeslots: no input above 512 cells | peak 21 cells | `make sched-perf` |
| Same: mean VOQ occupancy at most 1.5 times the maximum-weight-matching model | 85.17 against 45.27 cells, 1.88 times (missed) | `make sched-perf` |
| Same: matched weight at least 0.9 of the maximum | 0.674 (missed) | `make sched-perf` |
| Scheduler, diagonal traffic at 0.9 load: no input above 512 cells | peak 46 cells | `make sched-perf` |
| Same: mean VOQ occupancy at most 1.5 times the model's | 118.45 against 37.53 cells, 3.16 times (missed) | `make sched-perf` |
| Same: matched weight at least 0.9 of the maximum | 0.795 (missed) | `make sched-perf` |
| Scrubbing: every SRAM word within 2^20 cycles under full traffic | met by the scrubber alone at 75% memory load (scrub bench, test `pacing`); not measured in the block | `make test-scrub` |
| Data link share of the idle latency, 2 cycles from the egress to the link | 2 cycles | `make test-dll` (test `tx_latency`) |
| Idle latency of a 64-byte posted write, 48 cycles or fewer | not measured (top bench does not pass yet) | `make latency` |
| Link utilization at least 95% | not measured | |
| 384 MHz at the ASAP7 slow corner | not measured (`make synth` and `make pnr` do not exist yet) | |

The Murphi models of the Ack/Nak protocol (805,699 states) and of the replay
pipeline (615,781 states, 143 s on two threads) pass under `make model`.

## Known issues

Each line gives an open problem and its reason.

- The scheduler misses the occupancy and matched-weight targets (see the results). The miss comes from the planned FSA-M algorithm at N = 9 with about one cell per VOQ: the retained matching mostly drops to weight zero once granted, and the weight-blind wavefront fill supplies most pairs. NumPy variants of the merge and fill did not reach the targets either, and a change of algorithm needs a design review.
- The block does not yet carry traffic end to end: in the top bench a configuration read from the CPU to bus 1 never leaves root port 0, so every top-level test but `reset_first_access` fails, and `make latency` reports no figure. The failing tests stay in `dv/top/bench.mk` as known failures, each cut after thirty seconds of wall time: smoke, enumerate, cpu_mem, cpu_cfg, dma, peer, reset_mid_traffic, link_down_mid, hot_reset, retrain_width, link_faults, timeout, contain_uncorr, contain_peer_table, contain_host_read, ordering, packed_relaxation, mps_change, mps_split_credits, continuation_credits, claim_starvation, credit_stall, host_read_stall, host_arbitration, cpu_read_buffer, fixed_wrap, intx_msg, link_util, link_util_mixed, random_all, scrub_pass and latency.
- Two sets of link partner models still exist. The data link bench and the top bench share `wk_lp_phy` and `wk_lp_dll`, but the partner bench tests `wk_phy_model`, `wk_partner_dll` and `wk_endpoint_model` against each other, so that set and `wk_link_pkg` stay until the partner bench is rebuilt on the `wk_lp_*` models.
- The mutants table (30 one-line faults across the units) is committed, but its run did not finish before this landing, so `make mutants` is not yet part of the CI command.
- The host bridge keeps output 8 busy while the CPU stalls R in the middle of a completion, and it returns write responses in AW order for all IDs.
- The table of forwarded peer non-posted requests is not built, so containment does not answer peer requests already sent to the contained port.
- Two-cell grants are not built, so alternating 76-byte and 16-byte TLPs are expected to hold a link near 87% busy. Link utilization has not been measured.
- A gap of the egress inside a TLP that has started on the link cuts the packet short with a nullified closing beat, and the TLP only reaches the partner in the replay that the partner's Nak or the replay timer starts. The egress passes pauses of its own input through, and each pause inside a TLP costs a replay round trip.
- SRAM contents are not written after reset by the VOQ stores and reassembly pools, so background scrubbing of words never written since power-up can count false double-bit errors and raise SCRUB_UNCORRECTABLE.
- ECC_LAST carries no word address for errors found by functional reads, because the scrub interface carries no read address (scrub bench, test `functional_address`).
- A host request that times out while queued in input 8 is not removed from the store, because no expiry path from the completion tracker to the VOQ is defined. Only a request still in the host bridge's output register is dropped.
- A double-bit error in a link or descriptor word of input 8 leaks the affected cells, because input 8 is never reinitialized.
- A change of a port's read completion boundary while completions are queued can leave a reservation one header credit off, because the RCB does not travel with the TLP.
- Output 8's quotas cannot each hold nine partial TLPs of the largest size inside its 128-cell pool, as the architecture asks.
- With 256 replay-buffer words at most 239 TLPs can be unacknowledged, so the 2048-outstanding limit is never reached.
- Yosys's `setundef -undriven` finds about 54,000 undriven bits inside the flattened block, feeding process multiplexers, which neither Yosys's `check` nor Verilator's lint reports. They have not been traced. The elab check counts undriven top-level outputs and the nets that `check` reports.
- The receive side of the data link layer gives its verdict 3 cycles after the last packet beat, not the 2 of its latency share, when that beat carries more than 6 bytes, because those bytes leave in one more output beat (dll bench, test `rx_latency`). The 64-byte posted write of the idle-latency target is not affected.
- The Murphi replay-pipeline model checks no progress property, only safety and deadlock, because rumur's liveness proof over its 600,000 states would take over twenty minutes on two cores.
- Coverage, formal proofs, synthesis and layout have not been run. Timing figures in the unit chapters are pre-placement estimates.
