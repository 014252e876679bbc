Synthesis and timing
====================

The block is synthesized with the stock OpenROAD flow for ASAP7 and timed with
OpenSTA at 384 MHz at the slow corner (``CORNER = WC``). Every run takes its
settings from one config, ``syn/config.mk``, and its constraints from one file,
``syn/constraint.sdc``. Arrays over 4,096 bits are built from the PDK's
``fakeram7_256x256``, ``fakeram7_256x32`` and ``fakeram7_128x64`` macros behind
``wk_ram_1rw``, and smaller arrays from flops.

Constraints
-----------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Value
   * - Core clock ``clk``
     - 2,604 ps, ideal before placement
   * - Input and output delay, maximum
     - 521 ps (a fifth of the period)
   * - Input delay, minimum
     - 130 ps
   * - Output delay, minimum
     - -26 ps
   * - ``rst_n``
     - false path before placement, because the reset net is buffered only
       at placement

Whole block
-----------

``make synth`` synthesizes the block unit by unit, because a flat run of the
whole block did not reach technology mapping within 25 minutes and a
hierarchical run maps each of its 1,931 uniquified modules separately. The
block is read once with slang and the hierarchy kept. The undefined constants
that slang ties to the modport outputs that a unit leaves unassigned are
dropped (``syn/canonicalize.tcl``), and the block is cut at the instances of
``wk_root_port``, ``wk_voq``, ``wk_sched``, ``wk_xbar``, ``wk_reasm``,
``wk_reasm_quota``, ``wk_host_bridge``, ``wk_cpl_tracker``, ``wk_contain``,
``wk_cfg`` and ``wk_scrub`` (``syn/split.tcl``). Each unit is written out with
its own submodules and synthesized by the flow, ``SYNTH_JOBS`` at a time, with
its larger submodules kept and mapped one at a time. The glue (``wk_rc`` with
its containment views and error merges) is then synthesized with the units as
black boxes, and one OpenSTA run links the glue and the unit netlists and
reports the worst setup and hold paths by unit, within a unit and between
units.

The root ports, root-port inputs and root-port outputs differ only in their
port number, so the netlists of root port 0, input 0 and output 0 are placed
for all eight. A path that selects a bit by port number is therefore timed on
the bit of port 0 in every copy. Input 8 and output 8 have their own netlists.

Copies 0 and 1 of the root port, input and output are linked in the timing
run, and copies 2 to 7 enter it as black boxes (``SYNTH_STA_COPIES``). With
every copy linked, OpenSTA needs 11.8 GB, which a machine shared with other
jobs cannot always spare. A black box
has no timing arcs and no pin load, so the nets that fan out to all nine ports
(grants, crossbar data, containment state) are timed with two of their eight
root-port loads. ``SYNTH_STA_COPIES="0 1 2 3 4 5 6 7"`` links every copy.

The root port is mapped flat (``SYNTH_FLAT``). Its ingress and egress share
the port's configuration and containment interfaces with the data link layer
and the forwarded-request table, and with the hierarchy kept every modport
output that one of them leaves unassigned becomes an undriven output port,
which Yosys reports as a second driver of the net (43 nets). Flattening removes
them, as in ``make elab``, so none of them is a real second driver.

``make synth SYNTH_TOP=<unit> SYNTH_PARAMS="<name> <value>"`` synthesizes one
unit alone from the same config and constraints, and ``make synth-units`` does
so for every distinct unit. A unit alone times its own paths and the paths to
and from its ports against a fifth of the period, and paths between units are
timed only in the whole-block run. Its mapping also differs from the mapping inside the
block, so the two slacks of one unit can differ.

Results
-------

``make synth`` ran to its end on the current RTL, every unit synthesized from
the block's own netlist. The block has 4,742,909 cells and 833,185 um2 before
placement, memory macros included.

.. list-table::
   :header-rows: 1
   :widths: 40 15 20 25

   * - Unit netlist
     - Instances
     - Cells
     - Area (um2)
   * - Glue (``wk_rc``)
     - 1
     - 11,980
     - 1,194
   * - ``wk_voq`` (input 0)
     - 8
     - 249,988
     - 49,326
   * - ``wk_voq`` (input 8)
     - 1
     - 222,955
     - 45,398
   * - ``wk_root_port`` (port 0, flat)
     - 8
     - 128,631
     - 20,134
   * - ``wk_reasm`` (output 0)
     - 8
     - 97,849
     - 15,621
   * - ``wk_reasm`` (output 8)
     - 1
     - 105,001
     - 16,538
   * - ``wk_host_bridge``
     - 1
     - 286,085
     - 50,929
   * - ``wk_sched``
     - 1
     - 131,310
     - 15,716
   * - ``wk_xbar``
     - 1
     - 41,174
     - 4,739
   * - ``wk_cpl_tracker``
     - 1
     - 34,953
     - 4,401
   * - ``wk_contain``
     - 1
     - 31,585
     - 4,703
   * - ``wk_cfg``
     - 1
     - 29,296
     - 3,889
   * - ``wk_reasm_quota``
     - 1
     - 21,522
     - 2,771
   * - ``wk_scrub``
     - 1
     - 15,304
     - 2,250

No setup path fails at 384 MHz. The worst path, at +97.0 ps over 54 levels,
starts at the flow-control state of root port 0's data link layer
(``u_dll.u_fc.state``) and leaves the port as its link-active flag.
``wk_contain`` merges that flag into ``contain.blocked[0]``, which holds back
the output valid of the host bridge's multiplexer (``u_mux``). The path then
runs through the split stage of input 8's write path (``u_write/u_split``) and
ends at the credit-return accumulator of input 8 (``acc_data_q``). It crosses
four units without a register, so no unit laid out alone times it. The same
path had +382.7 ps on an earlier RTL, before the input store's split path.

.. list-table::
   :header-rows: 1
   :widths: 30 30 14 26

   * - From
     - To
     - Setup slack (ps)
     - Endpoint
   * - ``wk_root_port`` (``u_dll.u_fc.state``)
     - ``wk_voq`` (input 8)
     - +97.0
     - ``acc_data_q``
   * - ``wk_root_port`` (``u_dll.u_fc.state``)
     - ``wk_cfg``
     - +169.2
     - ``u_blk/u_host_discards``
   * - ``wk_root_port`` (``u_dll.u_fc.state``)
     - ``wk_host_bridge``
     - +304.3
     - ``u_mux/data_avail_q``
   * - ``wk_root_port`` (``u_dll.u_fc.state``)
     - ``wk_reasm`` (output 0)
     - +379.9
     - ``uncorr_q``
   * - ``wk_root_port`` (``u_dll.u_fc.state``)
     - ``wk_sched``
     - +506.9
     - ``u_merge/delta``
   * - ``wk_root_port`` (port 0)
     - ``wk_root_port`` (port 1)
     - +573.6
     - Data credits of ``u_egress``

The worst path inside each unit that reaches the report is given below.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Unit
     - Setup slack (ps)
     - Worst path
   * - ``wk_voq`` (input 8)
     - +397.9
     - ``u_write/commit_q`` to the count of TLPs lost at a reinitialization
       (``host_lost_q``)
   * - ``wk_voq`` (input 0)
     - +428.2
     - ``u_flush/state_q`` to the row registers of the link memory
   * - ``wk_host_bridge``
     - +529.8
     - ``s_axi_arlen`` to ``s_axi_arready``, port to port
   * - ``wk_root_port`` (port 0)
     - +565.8
     - ``u_peer.sweep_q`` to ``u_peer.free`` (forwarded-request table)

The report keeps the worst path to each of the 20,000 worst endpoints, so
every other path has at least the slack of the last of them. The worst hold
slack is +61.7 ps, on flops that drive output ports, with the clock still
ideal.

Note that ``contain.blocked[0]`` fans out to every port and is driven by a
single OR3x1 gate before placement. On the earlier RTL, with every copy linked
(``make synth SYNTH_STA_COPIES="0 1 2 3 4 5 6 7" SYNTH_PATHS=1000``), that
gate took 425.6 ps instead of 149.7 ps and the worst path lost 330.8 ps. That
run was not repeated on the current RTL, where the same loss would take the
worst path below zero. The figure is pessimistic for this net. A root port and
a root-port output load only their own bit of ``contain.blocked``, but every
copy is port 0's netlist, so all eight copies load bit 0 and bits 1 to 7 carry
none of that load. Only the inputs load every bit.

On the eight-core machine, shared with a layout and a gate-level simulation,
the run took 120 minutes from the split to the report.

Units alone
-----------

The units below were synthesized alone on the current RTL. A unit alone times its own paths and the paths to and
from its ports against a fifth of the period, and paths between units are
timed only in the whole-block run, so the worst path between flops is given
as well. No setup path fails, and the worst hold slack of each unit is
+61.7 ps, on flops that drive output ports.

.. list-table::
   :header-rows: 1
   :widths: 18 14 10 9 9 40

   * - Unit
     - Make target
     - Cells
     - Area (um2)
     - Setup slack (ps)
     - Worst path
   * - ``wk_voq`` (input 0)
     - ``make synth SYNTH_TOP=wk_voq SYNTH_PARAMS="INPUT 0"``
     - 218,845
     - 45,222
     - +317.8
     - ``sched.grant_valid`` through the head to the write data of the link
       memory and its SECDED encoder, port to macro, 38 levels
   * -
     -
     -
     -
     - +617.7
     - ``u_head/unit_count`` to the address of the descriptor memory, between
       flops, 34 levels
   * - ``wk_voq`` (input 8)
     - ``make synth SYNTH_TOP=wk_voq SYNTH_PARAMS="INPUT 8"``
     - 214,946
     - 44,566
     - +289.1
     - ``sched.grant_valid`` through the posted departure count of the
       ordering engine (``u_order/posted_out_q``), port to flop, 39 levels
   * -
     -
     -
     -
     - +477.4
     - ``u_write/commit`` to the count of TLPs lost at a reinitialization
       (``host_lost_q``), between flops, 45 levels
   * - ``wk_peer_table`` (port 0)
     - ``make synth SYNTH_TOP=wk_peer_table``
     - 33,869
     - 4,605
     - +523.4
     - ``age_limit`` through the age compare and the freed entries to
       ``free``, port to flop, 34 levels
   * -
     -
     -
     -
     - +1,324
     - ``leave_key_q`` to ``closing_q``, between flops, 28 levels
   * - ``wk_contain`` (43 discard sources)
     - ``make synth SYNTH_TOP=wk_contain SYNTH_PARAMS="NUM_DISCARD_SRC 43"``
     - 30,940
     - 4,624
     - +1,305.3
     - ``u_count/valid_q`` to the DISCARD_REPLAY increment of port 4
       (``inc_q``), between flops, 25 levels
   * - ``wk_host_bridge``
     - ``make synth SYNTH_TOP=wk_host_bridge``
     - 282,559
     - 50,492
     - +482.9
     - ``s_axi_arlen`` to ``s_axi_arready`` through the AR room check of
       ``u_sub_rd``, port to port
   * -
     -
     -
     -
     - +624.5
     - ``u_sub_rd/bu_len_q`` to ``u_sub_rd/u_req_fifo``, between flops
   * - ``wk_reasm`` (output 0)
     - ``make synth SYNTH_TOP=wk_reasm SYNTH_PARAMS="OUTPUT 0"``
     - 97,246
     - 15,621
     - +533.7
     - ``contain.reasm_valid`` through the moved counts to the class discard
       count ``dropped_q``, port to flop
   * -
     -
     -
     -
     - +1,500
     - ``phase_q`` to the address of pool bank 0, between flops
   * - ``wk_reasm`` (output 8)
     - ``make synth SYNTH_TOP=wk_reasm SYNTH_PARAMS="OUTPUT 8"``
     - 103,914
     - 16,437
     - +693.0
     - ``contain.blocked[8]`` to ``dropped_q``, port to flop
   * -
     -
     -
     -
     - +1,030
     - ``u_list/queue_head`` to the write enable of both pool banks, between
       flops

The inputs differ from their earlier figures only by the SECDED wrapper, which
now keeps four reported words in each of its memories. Input 0 has 2,479 cells
more than before (216,366) and input 8 has 1,877 more (213,069). The worst
path of input 0 was +287.1 ps before, into the address of the link memory, and
that of input 8 was +235.5 ps, through the same posted departure count. From
the write stage's commit register, input 0 reaches ``stored_q`` with +646.1
ps, and its discard counters (``discard_q``) are reached from the read
pipeline of the link memory with +675.5 ps.

The forwarded-request table is timed with its defaults, which are those of root
port 0 (32 entries, a 24-bit age). Each entry's orphan mark compares the
entry's source port with the registered requester resets. Every endpoint of the
table is reported, and the worst path into an orphan mark has +1,333 ps. It
starts at ``age_limit`` and passes through the clear of the aged entry, and no
path from the registered requester resets is worse than that.

The containment unit takes the 43 discard sources that the block passes to it,
one more than in its earlier figures (30,862 cells and +1,273 ps with 42). Its
worst path is still the count of the DISCARD_REPLAY increment over every source
and the replay drop count. The sequencer's worst path, from the stage of port
7 to the STEP output (``stat.step``), has +1,689 ps over 7 levels, and its worst
path between its own flops has +1,900 ps, with no multicycle path.

The logic added for the count of dropped CPU writes is far from the worst
paths of the bridge. The flops that carry the count to the containment unit
(``discard.valid`` and ``discard.port``) are not among the 20,000 worst
endpoints, whose slack reaches +1,442 ps. The worst path from the write
splitter's burst queue, whose decoded entry now decides whether a segment is
pushed, reaches the data queue with +1,283 ps. The port-to-port path from
``contain.blocked`` through the multiplexer's ended-tag check to
``contain.discard_pulse[8]`` has +1,270 ps. Every endpoint of the two
reassembly runs is reported, and the worst path into the pool scan
(``g_scan.u_scan``) has +1,239 ps, from ``contain.reasm_valid``.

On two cores each input took 15 minutes, the forwarded-request table 2
minutes, the containment unit 3 minutes, the bridge 27 minutes, and each
reassembly 6 to 7 minutes.

Gate-level checks
-----------------

``make pnr`` ends with two checks of the netlists that ``make synth`` leaves
in the same build folder (``GATE_BLOCK`` can name the block folder of another
build). ``make gate-x`` and ``make gate-test`` run them alone. Both need the
PDK's cell models from ``FLOW_HOME``. The flops of those models are
user-defined primitives that start at X in Icarus and that Verilator 5.052
also accepts.

From X
~~~~~~

``make gate-x`` simulates every unit netlist of the block run (the units of
``split/units.txt``) alone in Icarus, ``GATE_JOBS`` at a time. Every flop and
every word of the memory macro models (``rtl/prim_sim_macros.f``) starts at X,
and the unit's inputs are held at zero, which is the idle state of every valid
and request. ``rst_n`` is held low for 16 cycles and then released. Every
output of the unit is checked in every cycle from the second clock edge of the
reset to its end, and again from INIT_CYCLES (1,024 cycles) after the reset
for 64 cycles. An output bit at x or z fails the unit.

A data output may be X while every output that qualifies it is known to be
low. ``dv/gate/qualified.tsv`` lists each such output with its qualifiers and
the reason (for example ``tlp_out.data`` of ``wk_reasm``, qualified by
``tlp_out.valid``). A line names a unit or every copy of it (``wk_voq`` for
inputs 0 and 8).

A check of the whole block would take the same form, with the control outputs
below required to be known, and with the transmit beat fields and the AXI
payloads, IDs and responses qualified by their valid. Its qualified outputs
are not yet listed, because the block netlist has not been simulated.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Group
     - Control outputs of ``wk_rc``
   * - Link
     - ``link_disable``, ``link_retrain``, ``tx_valid``
   * - AXI subordinate
     - ``s_axi_awready``, ``s_axi_wready``, ``s_axi_arready``,
       ``s_axi_bvalid``, ``s_axi_rvalid``
   * - AXI manager
     - ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_arvalid``,
       ``m_axi_bready``, ``m_axi_rready``
   * - Interrupts
     - ``intx``, ``irq``

Top test
~~~~~~~~

``make gate-test`` builds the top bench with Verilator, with the netlist of
each unit in ``GATE_TEST_UNITS`` (default ``wk_sched``) in place of its RTL
and the rest of the block as RTL, and runs the top tests of ``GATE_TESTS``
(default ``reset_first_access`` and ``smoke``). A wrapper with the unit's RTL
ports instantiates the netlist (``dv/gate/wrap_unit.py``), so a listed unit
must have one instance in the block, and the checkers that bind into its RTL
are left out of that build.

Results of the gate-level checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-x`` ran on the thirteen unit netlists of the last ``make synth``
of the current RTL, one at a time, in 12 minutes with at most 3.0 GB. Every
unit passed. The check fails as it should on a copy of the scheduler's netlist
in which the reset of one flop of the phase counter was removed. 39 of its 77
outputs are then X after initialization, 9 of them (the phase of every input)
from the second reset edge on.

.. list-table::
   :header-rows: 1
   :widths: 30 20 16 16 18

   * - Unit netlist
     - Cell instances
     - Outputs
     - Qualified
     - Result
   * - ``wk_host_bridge``
     - 286,077
     - 101
     - 36
     - pass
   * - ``wk_voq_0`` (input 0)
     - 249,962
     - 89
     - 8
     - pass
   * - ``wk_voq_8`` (input 8)
     - 222,929
     - 89
     - 8
     - pass
   * - ``wk_sched``
     - 131,310
     - 77
     - 0
     - pass
   * - ``wk_root_port_0`` (port 0, flat)
     - 128,629
     - 61
     - 12
     - pass
   * - ``wk_reasm_8`` (output 8)
     - 104,991
     - 49
     - 13
     - pass
   * - ``wk_reasm_0`` (output 0)
     - 97,839
     - 49
     - 13
     - pass
   * - ``wk_xbar``
     - 41,174
     - 90
     - 9
     - pass
   * - ``wk_cpl_tracker``
     - 34,953
     - 49
     - 7
     - pass
   * - ``wk_contain``
     - 31,585
     - 39
     - 0
     - pass
   * - ``wk_cfg``
     - 29,296
     - 170
     - 2
     - pass
   * - ``wk_reasm_quota``
     - 21,522
     - 8
     - 0
     - pass
   * - ``wk_scrub``
     - 15,304
     - 109
     - 0
     - pass

``make gate-test`` with the scheduler's netlist in the top bench passed
``reset_first_access`` (1,994 cycles) and ``smoke`` (9,794 cycles, 16 TLPs
delivered through the crossbar). Verilator took about 12 minutes and 3.9 GB to
build the bench, and the C++ compiler up to 4.0 GB per file, and ``smoke`` ran
at 97 cycles per second of CPU time, against about 1,375 with the RTL. The
build was finished with one compile job, because a layout shared the machine.

Output 3's reassembly, synthesized alone
(``make synth SYNTH_TOP=wk_reasm SYNTH_PARAMS="OUTPUT 3"``, 97,208 cells in
4 minutes 48 seconds on two cores), passes the same check. No other root-port
copy has been synthesized, and the glue has not been simulated, because it
instantiates the units.

The block as one netlist has not been checked. Its root-port copies 1 to 7
would need netlists of their own, its glue would have to connect each bit of
``credit[j].claim_req`` to the input that drives it, and at about 11 KB a cell
Icarus would need about 50 GB for its 4.7 million cells. The README known
issues give the details.
