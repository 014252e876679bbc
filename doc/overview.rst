Overview
========

Wicklow-RC is a PCI Express root complex built around a nine-port
input-queued cell crossbar. Ports 0 to 7 are Gen3 x4 root ports, each with a
data link layer and an ingress and egress transaction layer. Port 8 is the host
port, formed by the host bridge and the completion tracker. Each TLP that
enters the block is cut into 64-byte cells, queued at its input in a virtual
output queue (VOQ), moved across the crossbar under the FSA-M scheduler and
reassembled at its output before it leaves. Ordering, routing, scheduling and
containment are all decided inside the block.

Block diagram
-------------

::

      link 0..7                                       AXI subordinate  AXI manager
   (128-bit beats)                                    (CPU requests)   (DMA, MSI)
          |                                                  |              ^
   +------v---------------- wk_root_port x8 -----+   +-------v--------------+-------+
   |  wk_dll --> wk_tl_ingress ------------------+-->|        wk_host_bridge        |
   |    ^                                        |   |  AXI ID map, read buffer     |
   |    +------- wk_tl_egress <--------------+   |   |  wk_cpl_tracker (64 tags)    |
   +-----------------------------------------|---+   +--+-------------------^-------+
              |                              |          |                   |
              | TLPs (input 0..7)            |          | TLPs (input 8)    |
              v                              |          v                   |
   +-------------------------------------------------------------------------------+
   |  wk_voq + wk_order x9    512-cell SECDED store, 9 VOQs x 3 classes per input  |
   |        |  weights, needs                 ^ grants                             |
   |        +----------------> wk_sched ------+                                    |
   |        | cells (4 beats)       | selection                                    |
   |        v                       v                                              |
   |                 wk_xbar  9 x 9, 128-bit                                       |
   |                     | cells                                                   |
   |                     v                                                         |
   |  wk_reasm x9    128-cell pool, nine contexts per output, release in order     |
   +------------------|----------------------------------------|-------------------+
                      | TLPs (output 0..7)                     | TLPs (output 8)
                      +--> wk_tl_egress                        +--> wk_host_bridge

   wk_cfg      configuration space of the root ports, block registers
   wk_contain  error collection, containment sequence, header log, MSI request
   wk_scrub    background scrubbing of all SRAMs, ECC and upset logging

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 8 74

   * - Unit
     - Count
     - Takes in and gives out
   * - ``wk_dll``
     - 8
     - Link beats in and out. Gives the ingress a cut-through TLP stream with
       the LCRC verdict on the last beat, takes whole TLPs from the egress,
       exchanges flow-control credits with both
   * - ``wk_tl_ingress``
     - 8
     - Checks and routes each TLP and sends it cut-through into the VOQ of its
       input with routing and ordering sideband. Allocates credits as the store
       returns them
   * - ``wk_voq``, ``wk_order``
     - 9
     - Cell store and queues of one input. Gives the scheduler a weight and a
       credit need per VOQ, sends granted cells to the crossbar, returns
       credits to the ingress
   * - ``wk_sched``
     - 1
     - Takes weights and needs, gives one grant per input and one selection
       per output each timeslot, and reserves credits and pool cells
   * - ``wk_xbar``
     - 1
     - Moves each granted cell from its input to its output
   * - ``wk_reasm``
     - 9
     - Rebuilds TLPs from cells and releases whole TLPs to the egress or the
       host bridge. Output 8 keeps a quota ledger that acts as its credits
   * - ``wk_tl_egress``
     - 8
     - Keeps the link partner's credit ledger, broadcasts available credits,
       hands TLPs to the data link layer
   * - ``wk_host_bridge``
     - 1
     - AXI subordinate and manager. Turns CPU requests into TLPs for input 8
       and TLPs from output 8 into AXI writes, reads and CPU responses
   * - ``wk_cpl_tracker``
     - 1
     - Tags of host requests, completion matching, triplicated time base and
       expiry stamps, voted sweeper
   * - ``wk_contain``
     - 1
     - Collects error events, runs the containment and port reset flush one
       port at a time, logs headers, requests the MSI
   * - ``wk_cfg``
     - 1
     - Configuration space of the root ports and the host bridge function,
       block registers, ``irq``
   * - ``wk_scrub``
     - 1
     - Scrub requests to all SRAMs, ECC and TMR logs

``wk_dll``, ``wk_tl_ingress`` and ``wk_tl_egress`` of one root port are grouped
in ``wk_root_port``. Units meet through the SystemVerilog interfaces of
``rtl/common``, and ``wk_rc`` has flat ports only.

.. list-table:: Interfaces between units
   :header-rows: 1
   :widths: 22 30 48

   * - Interface
     - Between
     - Carries
   * - ``wk_tlp_if``
     - DLL, ingress, VOQ, reassembly, egress, host bridge
     - TLP beats with start, end, byte count, verdict, nullify and sideband
   * - ``wk_fc_if``
     - Ingress, egress and DLL of one port
     - Credits allocated, partner limits, UpdateFC requests
   * - ``wk_credit_ret_if``
     - VOQ to ingress
     - Credits of TLPs that left the store
   * - ``wk_sched_if``
     - VOQ and scheduler, one per input
     - Weights, needs, grants and the timeslot phase
   * - ``wk_credit_if``
     - Egress or output 8 ledger, inputs and scheduler, one per output
     - Available credits, pool space, MPS, claims, reservations
   * - ``wk_xbar_cfg_if``, ``wk_cell_if``
     - Scheduler, crossbar, VOQ and reassembly
     - Selections and cell beats with sideband
   * - ``wk_tag_if``
     - Host bridge, completion tracker, VOQ of input 8
     - Tag allocation, completion lookup, tag end events
   * - ``wk_port_cfg_if``, ``wk_blk_cfg_if``, ``wk_mmio_if``
     - Configuration unit and the datapath
     - Windows, bus ranges, enables, timeouts, local register accesses
   * - ``wk_err_if``, ``wk_upset_if``, ``wk_scrub_if``
     - All units to containment and scrubbing
     - Error pulses with headers, TMR disagreements, scrub requests
   * - ``wk_contain_if``
     - Containment unit and the datapath units
     - Port state and the flush handshakes

Clocking and reset
------------------

The block runs on one clock of 384 MHz (2.604 ns) and has one synchronous,
active-low reset, ``rst_n``. The reset clears all control state, empties all
queues and takes all links to DL_Inactive. It also disables every link until
LINK_RESET_CYCLES after it, so that the link partners start again too. Queue memories are initialized after
reset, and no port accepts a transfer until that ends. Each root port also has
a port reset, caused by a link down or a hot reset, which returns its data link
layer to DL_Inactive and flushes the TLPs held for or from it through the
containment flush path while the rest of the block carries on. The datapath is
128 bits wide. A cell is four beats, so a crossbar timeslot is four cycles, and
all inputs and outputs move cells on a common timeslot phase.

Memories
--------

Each SRAM is a one-port ASAP7 fakeram macro behind ``wk_ram_1rw``, protected
by SECDED in 64-bit lanes through ``wk_ecc_ram``, with a scrub slot in its
access schedule. Arrays of 4,096 bits or fewer are flops.

.. list-table::
   :header-rows: 1
   :widths: 30 12 22 36

   * - Memory
     - Instances
     - Words x data bits
     - Traffic per word slot
   * - Replay buffer
     - 8
     - 256 x 256
     - Link write, replay read, scrub
   * - VOQ cell store, bank 0 and bank 1
     - 9 x 2
     - 512 x 256
     - Cell write, crossbar read in one fixed phase, scrub
   * - VOQ free list, links, descriptors
     - 9 x 3
     - 512 entries each
     - Enqueue, dequeue, flush, scrub
   * - Reassembly pool, bank 0 and bank 1
     - 9 x 2
     - 128 x 256
     - Crossbar write, egress read, scrub
   * - Host read buffer
     - 1
     - 512 x 256
     - Completion write, R read, scrub
   * - DMA read-data buffer
     - 1
     - 512 x 256
     - AXI R write, completion read into input 8, scrub

Triplicated registers hold the data link sequence numbers of each root port,
the contained state of each root port, and the completion tracker's time base,
expiry stamps and tag state.
