Configuration space and registers
=================================

``wk_cfg`` holds the configuration space of bus 0 and the block registers. Bus
0 carries the host bridge function at device 0 and root port p at device
p + 1, all as function 0. The host bridge forwards each bus 0 ECAM access and
each register window access over ``wk_mmio_if``, and ``wk_cfg`` answers it
from its own registers or from the status that the containment unit and the
scrubber keep. The register layout is that of `Interface specification
<interface.rst>`_ and ``sw/wk_rc_regs.h``, and the error registers follow
`Errors and containment <errors.rst>`_.

The unit also drives every configuration field that the datapath uses, sends
the MSI that ends a containment sequence, and drives ``irq``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Port
     - Direction
     - Use
   * - ``clk``, ``rst_n``
     - in
     - Core clock and synchronous reset, active low
   * - ``mmio``
     - ``wk_mmio_if.cfg``
     - ECAM and register accesses from the host bridge
   * - ``port[8]``
     - ``wk_port_cfg_if.cfg``
     - Fields of each root port to the datapath, link status back
   * - ``blk``
     - ``wk_blk_cfg_if.cfg``
     - Completion timeout, prescaler, claim wait, stall limit, scrub enable
   * - ``contain``
     - ``wk_contain_stat_if.cfg``
     - Error controls and write strobes to ``wk_contain``, error and
       containment state back, MSI request
   * - ``scrub``
     - ``wk_scrub_stat_if.cfg``
     - Scrubber counters and logs, their clear requests
   * - ``stat``
     - ``wk_blk_stat_if.cfg``
     - Scheduler and host port events for the block counters
   * - ``msi``
     - ``wk_tlp_if.src``
     - MSI memory writes toward the host input
   * - ``irq``
     - out
     - Block interrupt

Access path
-----------

The unit takes one access at a time. ``mmio.ready`` is high while no access is
in flight and the unit is out of reset, and an access is taken in a cycle in
which ``req`` and ``ready`` are both high. The next cycle decodes the function
and the dword, reads the addressed register and commits a write. The cycle
after that presents ``rsp_valid`` with ``rdata`` for one cycle, and ``ready``
returns one cycle later. A write therefore takes effect before its response,
which is ahead of the AXI B response as the specification requires.

``rsp_err`` is never set. Bus 0 functions other than the nine above, and any
bus other than 0, read all ones and ignore writes, which is the value a
configuration read of a missing device returns. The host bridge then answers
OKAY with all-ones data, as the response summary of the specification
prescribes for bus 0, and enumeration skips the function.

Writes apply per byte lane under ``be``. A write with no byte enabled changes
nothing and clears no counter. Each stored register keeps only its writable
bits, and a read combines them with the read-only values.

Root ports
----------

Each root port is a ``wk_cfg_port`` instance with its Type 1 header, the power
management, MSI and PCI Express capabilities and the vendor-specific extended
capability. It stores the writable fields itself and reads the error,
log, counter and containment fields from ``wk_contain``. Its outputs to the
datapath follow the stored fields without delay.

.. list-table:: Datapath fields of ``wk_port_cfg_if``
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Source
   * - ``mem_base``, ``mem_limit``
     - Memory Base and Limit bits 15:4
   * - ``pref_base``, ``pref_limit``
     - Prefetchable Base and Limit bits 15:4 with their upper 32 bits
   * - ``sec_bus``, ``sub_bus``
     - Secondary and Subordinate Bus Number
   * - ``mem_enable``, ``bus_master``
     - Command bits 1 and 2
   * - ``hot_reset``
     - Bridge Control bit 6 (Secondary Bus Reset)
   * - ``mps``
     - Device Control bits 6:5 after values above 512 bytes are stored as 512
   * - ``rcb_128``
     - Link Control bit 3
   * - ``ido_req_en``, ``ido_cpl_en``
     - Device Control 2 bits 8 and 9
   * - ``link_disable``
     - Contained, or Link Control bit 4, or Secondary Bus Reset
   * - ``retrain``
     - One-cycle pulse one cycle after a write of 1 to Link Control bit 5
   * - ``err_mask``, ``err_contain_en``
     - ERR_MASK and CONTAIN_ENABLE

``link_disable`` is the complete level request of the specification, so the
root port drives it to the boundary as it is. Link Status is formed from
``link_up``, ``rate``, ``width`` and ``dl_active``, and Link Training is
``!link_up && !link_disable``. The ``training`` input of the interface is
therefore not used. LINK_DISABLED of CONTAIN_STATUS reads the same
``link_disable`` level.

The vendor capability registers that change under hardware live in
``wk_contain``. Writes to them leave ``wk_cfg`` as one-cycle strobes, one cycle
after the write commits, and the state comes back as levels.

.. list-table:: Registers kept by the containment unit
   :header-rows: 1
   :widths: 30 70

   * - Register
     - Strobe on write
   * - ERR_STATUS
     - ``err_status_clear``, the ones written in valid class bits
   * - CONTAIN_CONTROL
     - ``trigger`` on a one in bit 0
   * - CONTAIN_STATUS
     - ``release_port`` on a one in bit 0
   * - HDR_LOG_STATUS
     - ``hdr_log_clear`` on a one in bit 31
   * - DISCARD_POSTED to MSG_DROPPED
     - ``count_clear`` of that counter on any write

ERR_MASK, ERR_SEVERITY, CONTAIN_ENABLE, the error reporting enables of Device
Control and the enables of Root Control are stored here and sent to
``wk_contain`` as levels. Device Status is stored here and set by the
``devsta_set`` pulses of ``wk_contain``. A bit set in the cycle of its
clearing write stays set.

Host bridge function
--------------------

Device 0 is a read-only Type 0 header with the IDs of the specification and
reads 0 everywhere else.

Block registers
---------------

``wk_cfg_blk`` holds the block registers of the register window. The control
registers drive ``wk_blk_cfg_if``. The scheduler and host port counters add
the values that ``wk_blk_stat_if`` presents in each cycle.

.. list-table:: ``wk_blk_stat_if``
   :header-rows: 1
   :widths: 25 75

   * - Signal
     - Counted in
   * - ``timeslot``
     - SCHED_TIMESLOTS, one per pulse
   * - ``grants``
     - SCHED_GRANTS, the grants issued in the cycle
   * - ``weight_sum``
     - SCHED_WEIGHT_SUM, the matched weight of the timeslot, presented once
   * - ``revoked``
     - SCHED_REVOKED, the matched pairs that revalidation dropped
   * - ``claims``
     - SCHED_CLAIMS, the claims raised in the cycle
   * - ``host_discard``
     - HOST_DISCARDS, the host requests dropped in the cycle by the bridge and
       the root port outputs (up to 9)
   * - ``host_timeout``, ``host_write_error``, ``host_uncorr``
     - HOST_TIMEOUTS, HOST_WRITE_ERRORS and HOST_UNCORRECTABLE.
       ``host_write_error`` also sets HOST_WRITE_ERROR of INT_STATUS

Every counter is a ``wk_reg_counter``, which saturates at FFFF_FFFFh and
restarts from the events of its own cycle when it is cleared, so an event in
the cycle of the clearing write is kept.

The scrubber's counters (passes, corrected, uncorrectable and upsets) have no
clear request on ``wk_scrub_stat_if`` and wrap at 2^32. SCRUB_PASSES,
ECC_CORRECTED, ECC_UNCORRECTABLE and UPSET_COUNT therefore each keep a
saturating counter of their own that adds the scrubber counter's increase of
every cycle, taken modulo 2^32 one cycle late. ECC_LAST, UPSET_STATUS and
UPSET_LAST read the scrubber's logs directly, and writes of ones clear them
through ``ecc_last_clear``, ``upset_status_clear`` and ``upset_last_clear``.

Interrupts
----------

INT_STATUS collects the causes of the specification. PORT_ERROR and
PORT_CONTAINED come from ``wk_contain``, HOST_ERROR from its host port input,
SCRUB_UNCORRECTABLE and UPSET from the scrubber, and HOST_WRITE_ERROR from
``wk_blk_stat_if``. ``irq`` is registered, so it follows INT_STATUS and
INT_ENABLE by one cycle, and it is low during reset.

MSI
---

``wk_contain`` holds ``msi_req`` with the port number until ``msi_done``. The
unit then registers that port's MSI capability and builds the TLP in the
next cycle. When MSI Enable and Bus Master Enable are both set it sends a
memory write of one dword on ``msi`` and raises ``msi_done`` once its last
beat is taken. Otherwise it raises ``msi_done`` without a TLP. ``msi_done``
stays high until ``msi_req`` falls.

.. list-table:: MSI write
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Value
   * - Fmt and Type
     - Memory write with a 3 DW header when the upper address is 0, else
       with a 4 DW header
   * - Length, First and Last DW BE
     - 1, Fh, 0h
   * - Requester ID, tag, TC, attributes
     - ``port_id(p)``, 0, 0, 0
   * - Address
     - Message Address and Message Upper Address
   * - Payload
     - Message Data in bytes 0 and 1, zero in bytes 2 and 3
   * - Beats
     - One beat of 16 bytes, or a header beat and a payload beat of 4 bytes
   * - ``meta``
     - Destination 8, class posted, ``order_id`` the requester ID, split
       512, all other fields 0

Reset
-----

``rst_n`` loads the reset values of the specification into every register
and clears the access path and the MSI state. ``ready`` is low while ``rst_n``
is low, and an access offered in the first cycle after reset is taken in that
cycle and reads reset values.

Verification
------------

The testbench in ``dv/cfg`` drives ``wk_mmio_if`` as the host bridge does and
stands in for the containment unit, the scrubber, the scheduler and the link
boundary. Expected values come from a register model written from the tables
of the specification (``dv/cfg/wk_cfg_model_pkg.sv``). The bound checker
``wk_cfg_chk`` asserts one access in flight, a response within four cycles
and only to a taken access, no error response, ready low in reset, MSI beats
held while waiting and only inside a request, and irq low after reset.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Checks
   * - ``reset_values``
     - Every dword of the eight root ports up to 14Ch and eleven offsets
       beyond, the host bridge function, the block registers, and the
       datapath fields at reset
   * - ``access_types``
     - Three passes of random data and byte enables over every root port
       dword with the write strobes each one must give and none elsewhere,
       Device Status set and cleared including a set in the cycle of its
       clear, and four passes over the block registers with the scrubber
       log clears
   * - ``enumeration``
     - The access sequence of cocotbext-pcie's ``RootComplex.enumerate``
       over bus 0 (IDs of devices 1 to 31, header type, BAR and expansion ROM
       sizing, capability walk, Device Control, bus mastering, MSI set-up,
       three-byte bus number writes, I/O and window registers), then window
       sizing with all ones
   * - ``datapath_outputs``
     - Random writes of every field the datapath uses, including MPS values
       above 512, with the contained input and link status varied, and
       retrain pulse counts
   * - ``absent_functions``
     - Every absent device and function of bus 0 and random other buses read
       all ones, and their writes change nothing
   * - ``counters``
     - Scheduler and host counters under random events, clears, a write with
       no byte enabled, the scrubber counters followed across a wrap of the
       source, and saturation after 2^18 cycles of the largest increments
   * - ``interrupts``
     - Each cause alone with and without its enable, a cause in the cycle of
       its clearing write, random causes, clears and enables
   * - ``msi``
     - 40 MSI requests over random ports, 32-bit and 64-bit addresses, MSI
       Enable and Bus Master Enable, with ready held low 70% of the time
   * - ``reset_first_cycle``
     - Reset with an access in flight, ready low in reset, an access in the
       first cycle after reset, reset values of the datapath fields

``make test-cfg`` runs these tests.

Timing
------

The unit was synthesized alone with ``make synth SYNTH_TOP=wk_cfg`` at the
ASAP7 slow corner and timed before placement at 2,604 ps, with an ideal clock,
no wire load, the reset input untimed and a fifth of the period as input and
output delay. No setup path fails. These are estimates, and the layout flow has
not been run.

.. list-table::
   :header-rows: 1
   :widths: 16 12 14 14 44

   * - Block
     - Cells
     - Area
     - Worst slack
     - Worst path
   * - ``wk_cfg``
     - 29,087
     - 3,851 um2
     - 1,344 ps
     - scheduler grant count input (``stat.grants``) to its block counter,
       15 levels
