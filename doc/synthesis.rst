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

``make synth`` synthesizes the block unit by unit. A flat run of the whole
block did not reach technology mapping within 25 minutes, and a hierarchical
run maps each of its 1,931 uniquified modules separately. The block is read
once with slang and the hierarchy kept. The undefined constants that slang ties
to the modport outputs that a unit leaves unassigned are dropped
(``syn/canonicalize.tcl``), and the block is cut at the instances of
``wk_root_port``, ``wk_voq``, ``wk_sched``, ``wk_xbar``, ``wk_reasm``,
``wk_reasm_quota``, ``wk_host_bridge``, ``wk_cpl_tracker``, ``wk_contain``,
``wk_cfg`` and ``wk_scrub`` (``syn/split.tcl``). Each unit is written out with
its own submodules and synthesized by the flow, ``SYNTH_JOBS`` at a time, with
its larger submodules kept and mapped one at a time. The glue (``wk_rc`` with
its containment views and error merges) is then synthesized with the units as
black boxes, and one OpenSTA run links the glue and every unit netlist and
reports the worst setup and hold paths by unit, within a unit and between
units.

The root ports, root-port inputs and root-port outputs differ only in their
port number, so the netlists of root port 0, input 0 and output 0 are placed
for all eight. A path that selects a bit by port number is therefore timed on
the bit of port 0 in every copy. Input 8 and output 8 have their own netlists.

The root port is mapped flat (``SYNTH_FLAT``). Its ingress and egress share
the port's configuration and containment interfaces with the data link layer
and the forwarded-request table, and with the hierarchy kept every modport
output that one of them leaves unassigned becomes an undriven output port,
which Yosys reports as a second driver of the net (43 nets). Flattening removes
them, as in ``make elab``, so none of them is a real second driver.

``make synth SYNTH_TOP=<unit> SYNTH_PARAMS="<name> <value>"`` synthesizes one
unit alone from the same config and constraints, and ``make synth-units`` does
so for every distinct unit. A unit alone sees the port delays above on every
port, so it is timed more strictly than inside the block, and no path between
units is timed this way.

Results
-------

The glue and the units that had been synthesized were linked and timed in one
OpenSTA run. The others entered that run as black boxes, so no path into or out
of them was timed.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 14 28

   * - Unit netlist
     - Instances
     - Cells
     - Area (um2)
     - In the timing run
   * - Glue (``wk_rc``)
     - 1
     - 10,653
     - 998
     - yes
   * - ``wk_root_port`` (port 0, flat)
     - 8
     - 116,796
     - 18,744
     - yes
   * - ``wk_host_bridge``
     - 1
     - 220,734
     - 36,490
     - yes
   * - ``wk_sched``
     - 1
     - 83,596
     - 10,496
     - yes
   * - ``wk_cpl_tracker``
     - 1
     - 33,169
     - 4,183
     - yes
   * - ``wk_contain``
     - 1
     - 27,858
     - 4,178
     - yes
   * - ``wk_cfg``
     - 1
     - 29,197
     - 3,856
     - no
   * - ``wk_xbar``
     - 1
     - 41,174
     - 4,739
     - no
   * - ``wk_reasm_quota``
     - 1
     - 21,522
     - 2,771
     - no
   * - ``wk_scrub``
     - 1
     - 13,268
     - 2,093
     - no
   * - ``wk_voq`` (input 0 and input 8), ``wk_reasm`` (output 0 and output 8)
     - 18
     - not synthesized
     - not synthesized
     - no

With these parts linked, no setup path fails at 384 MHz before placement. The
worst is the scheduler's A1 to A3 iteration path (``u_sched.u_iter``, marks to
marks, 50 cells) at +190.6 ps, followed by the iteration to merge path at
+226.4 ps. A flat mapping of ``wk_voq`` did not finish within an hour on the
shared machine, so the inputs, and with them the paths between the inputs and
the scheduler, crossbar and completion tracker, have not been timed in the
block.
