Containment unit
================

``wk_contain`` records the errors of the eight root ports, contains a port when
one of its uncorrectable errors has containment enabled, and runs the flush
sequence of `Errors and containment <errors.rst>`_ for containment and for
each port reset. It keeps the contained state of each port in a triplicated
register, the header logs, the error status and the discard counters, and it
asks ``wk_cfg`` for the MSI that ends a containment. The registers that
software sees are read through ``wk_cfg`` over ``wk_contain_stat_if``.

The unit has three parts. ``wk_contain_err`` records the errors of one port
(eight instances), ``wk_contain_seq`` holds the contained state and runs the
sequences, and ``wk_contain_count`` keeps the discard counters.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Port
     - Direction
     - Use
   * - ``clk``, ``rst_n``
     - in
     - Core clock and synchronous reset, active low
   * - ``err[9]``
     - ``wk_err_if.dst``
     - Errors of root port p at index p, already merged over its sources.
       Index 8 is the host port
   * - ``discard[NUM_DISCARD_SRC]``
     - ``wk_discard_if.dst``
     - Dropped TLPs, one source per unit instance and one for the CPU writes
       that the host bridge drops, 43 in the block
   * - ``replay_drop[8]``
     - ``wk_replay_drop_if.dst``
     - Unacknowledged TLPs dropped together by the data link layer of root
       port p at its entry to DL_Inactive
   * - ``contain``
     - ``wk_contain_if.ctrl``
     - Port state, the four step handshakes and ``reasm_force``
   * - ``stat``
     - ``wk_contain_stat_if.contain``
     - Error controls and write strobes from ``wk_cfg``, state in register
       layout, events, MSI request
   * - ``upset[8]``
     - ``wk_upset_if.src``
     - UPSET_CONTAIN disagreements of port p at index p
   * - ``link_up[8]``, ``dl_active[8]``
     - in
     - Link up from the boundary and DL_Active from the data link layer
   * - ``stall_event[9][8]``
     - in
     - Credit stalls, one row per ordering engine, one bit per root port
   * - ``flushing[8]``
     - out
     - The port has a port reset or containment flush waiting or running

A merged ``wk_err_if`` carries the OR of its sources' pulses. Its header is
taken as the header of the header-carrying error of that cycle. A source of
``wk_discard_if`` reports at most one TLP per cycle with the root port it is
counted at and its counter (``wk_discard_e``). Events for port 8 are ignored.
``replay_drop[p]`` carries a whole count for DISCARD_REPLAY of port p in one
cycle.

Error recording
---------------

An error is classified in the cycle it arrives, with ERR_MASK, ERR_SEVERITY,
CONTAIN_ENABLE and the reporting enables in force in that cycle. A write that
changes them in the same cycle therefore applies to later errors only. The
classification is registered and gives:

* one ``devsta_set`` pulse per cycle with the Device Status kinds detected,
  masked or not,
* the unmasked classes, which set ERR_STATUS in the next cycle,
* one ``port_error`` pulse when a reported kind is enabled in Root Control,
* a containment request when an unmasked uncorrectable class has containment
  enabled.

The lowest-numbered unmasked uncorrectable class of the cycle is taken by the
header log when its VALID is clear, and it is the REASON of a containment that
the cycle starts, whether or not that class itself has containment enabled.
HAS_HEADER is set when that class carries a header and the source presented
one with ``hdr_valid``. Header DW 3 is zero for a 3 DW header. A status bit or
VALID that is set in the cycle of its clearing write stays set. Correctable
classes have no severity or containment bits. ERR_CREDIT_STALL is raised for
port j by any row of ``stall_event``, and an UPSET_CONTAIN disagreement of
port p raises ERR_CORR_INTERNAL at port p.

An error presented on ``err`` sets the contained state two cycles later,
inside the specification's eight. ``wk_contain`` answers the host port index only with
``host_error`` for ERR_UNCORR_INTERNAL, which sets HOST_ERROR of INT_STATUS.

Containment and port reset
--------------------------

A containment request or a TRIGGER write starts containment of a port that is
not contained. The contained state is written at once (step 1), and the port
then waits for FLUSH. A link down (``link_up`` falling) or a hot reset
(Secondary Bus Reset rising) of a port that is not contained also starts a
sequence, without the contained state.

Each of FLUSH, REASM, TAGS, ANSWER and LOG is a stage that serves one port at a
time, and a port passes through them in that order. Different ports can be in
different stages at once, so a port waits only for a port that holds the same
stage and never for a whole sequence of another port. Ports waiting for a
stage are served in turn, starting after the port that held it last, so a
waiting port is passed over by at most seven others. A port takes a free
stage in the cycle after it becomes eligible.

Each stage is a four-phase handshake, and step 4 has two (the completion
tracker, then the port's forwarded-request table). The valid is raised only
once every done bit of that stage reads 0, it is held with the port number
until every done bit reads 1, and it then drops, so a unit sees its valid fall
between two requests. The done inputs are registered, so the valid stays high
for one more cycle after the last done bit rises, and the longest logic path
of a stage is one AND of nine registered bits.

.. list-table:: Steps
   :header-rows: 1
   :widths: 14 30 56

   * - STEP
     - Handshake
     - Ends when
   * - FLUSH
     - ``flush_valid``, ``flush_port``
     - ``flush_done`` of all nine inputs is high
   * - REASM
     - ``reasm_valid``, ``reasm_port``, ``reasm_force``
     - ``reasm_done`` of all nine outputs is high. The valid rises no earlier
       than 64 cycles after the port's FLUSH valid rose
   * - TAGS
     - ``tags_valid``, ``tags_port``
     - ``tags_done`` is high
   * - ANSWER
     - ``answer_valid``, ``answer_port``
     - ``answer_done`` of the port's table is high
   * - LOG
     - ``msi_req``, ``msi_port`` to ``wk_cfg``
     - ``msi_done``, for a containment only

The REASM valid waits for a counter started when the port's FLUSH valid rose,
because cells granted toward the port just before it was blocked are still
crossing. Their units must be reassembled before output p drops its TLPs and
its partner's ledger is cleared, or a unit completed after the clear would
count credits against a ledger that has none, and their requests must be in
the table before it is answered. The scheduler, store read, crossbar and
reassembly take about 24 cycles, and the counter gives 64.

Step bounds
~~~~~~~~~~~

Every stage except LOG has a bound, so a unit that never answers, such as an
output whose link takes no packet, cannot hold its port or any port behind
it. A stage counts cycles from its valid rising. A valid that is still high
after the bound of its stage drops in the next cycle whatever its done bits
read, and the port goes on to its next step. The valid of a stage rises
within 128 cycles of the port taking the stage (64 of them for the REASM
settle counter), and a stage whose valid has not risen by then ends as well.

.. list-table:: Bounds
   :header-rows: 1
   :widths: 16 24 60

   * - Stage
     - Valid high at most
     - Special rule
   * - FLUSH
     - 4,096 cycles
     -
   * - REASM
     - 704 cycles
     - ``reasm_force`` rises in cycle 640 of the valid and stays high with
       it. A forced output must reach its end state within 60 cycles without
       waiting for its link, its partner's credits or its egress
   * - TAGS
     - 256 cycles
     -
   * - ANSWER
     - 512 cycles
     -
   * - LOG
     - none
     - Waits only for the AXI manager to take the MSI

Every unit answers inside these bounds in normal operation, so a stage that
reaches its bound points at a fault of the unit. The REASM force point is set
by output p, which reports one discard per cycle after about 32 cycles of
settle, drop and purge. Its pool holds at most 128 cells of four packed
one-beat TLPs and nine partial units, 521 TLPs, so a healthy output raises
done within about 553 cycles and is never forced at 640. The exception is a
pool with a word flagged by the scrubber, which output p walks before the
drop (up to about 140 cycles, see the reassembly chapter). With more than
about 470 packed TLPs in that pool the stage is forced, and FORCED records
it, although every discard is still counted.

A stage that reaches its bound is logged per port in CONTAIN_STATUS. FORCED
has one bit per stage (bit 20 FLUSH, bit 21 REASM, bit 22 TAGS, bit 23
ANSWER), set when that stage of the port reached its bound (for REASM, when
``reasm_force`` rose). INCOMPLETE (bit 24) is set
when a stage ended without every done bit high, so the units may not have
finished the flush and some requests may be left unanswered. Both are read
only and are cleared when the next sequence of the port starts. A unit that
sees its valid fall before it raised done must return to idle and take the
next request normally.

Steps 2 to 4 of a port therefore end within 6,088 cycles of the port taking
FLUSH when no other port holds a stage it needs (the four bounds, 128
cycles before each valid and two for each change of stage), and within eight
times that when all eight ports are contained at once.

Port state
~~~~~~~~~~

A port reset ends after ANSWER. A containment goes on to LOG, whose valid
pulses ``port_contained`` (PORT_CONTAINED of INT_STATUS) together with the
first cycle of ``msi_req``. The units report their discards before they raise
done, the counters lag the units by three cycles, and the handshake takes
longer than that after the last discard of a step, so the counts of the
flushed TLPs are final when LOG starts. The egress and the data link layer of
a root port take no part in the stages and report on discard sources of their
own. The egress counts a TLP a few cycles after it drops it. The data link
layer reports its replay discards on ``replay_drop`` in the second cycle after
``link_up`` is first low or the port is first contained or in hot reset, so
DISCARD_REPLAY is final five cycles after the event. A sequence started by
that event waits at least 64 cycles before REASM, so the count is final well
before the sequence ends.

.. list-table:: CONTAIN_STATUS of each port
   :header-rows: 1
   :widths: 46 18 18 18

   * - Port state
     - CONTAINED
     - SEQUENCE_ACTIVE
     - STEP
   * - Idle
     - 0
     - 0
     - IDLE
   * - Port reset waiting for FLUSH
     - 0
     - 1
     - IDLE
   * - Contained, waiting for FLUSH
     - 1
     - 1
     - STOP
   * - Holding a stage, or waiting for REASM, TAGS, ANSWER or LOG
     - as the cause
     - 1
     - FLUSH, REASM, TAGS, ANSWER or LOG
   * - Contained after its sequence
     - 1
     - 0
     - HELD

REASON keeps the class of the last containment, or 1Fh for TRIGGER, until the
next containment. ``flushing`` is high from the start of a sequence to the end
of its ANSWER stage. The blocked state has two halves. ``blocked`` closes
output p and the port's link, and is ``contained || !dl_active || flushing``.
``held`` closes input p, and is high until the port's FLUSH stage has ended,
so the answers that enter input p in step 4 can leave it while the port stays
contained. The data link layer must stay in DL_Inactive while ``flushing`` is
high, which is how the port leaves DL_Inactive only after its flush.
``blocked`` and ``held`` of port 8 are always 0. ``wk_cfg`` forms
``link_disable`` from the contained state.

Meetings of events
------------------

.. list-table::
   :header-rows: 1
   :widths: 42 58

   * - Events that meet
     - Outcome
   * - Several errors of one port in one cycle
     - All are recorded. The lowest-numbered unmasked uncorrectable class
       takes the log and the REASON
   * - Errors of several ports in one cycle
     - Each port is recorded on its own. The contained ports all stop at
       once and take FLUSH in turn, lowest port first after a reset
   * - A new error of a port while its own sequence runs
     - Recorded. It starts nothing, because the port is contained
   * - A containment of a port while other ports' sequences run
     - The port stops at once and takes each stage as it comes free
   * - Two ports at the same stage, the first one's unit never answering
     - The stage ends at its bound for the first port, which is logged, and
       the second port takes it in the next cycle
   * - A containment of a port whose port reset is waiting
     - One sequence runs, followed by LOG
   * - A containment of a port during its own port reset flush
     - The contained state is set at once. The flush in progress finishes
       once and LOG follows it. A containment that reaches the unit after
       ANSWER has ended runs a new sequence of its own
   * - A link down or hot reset of a contained port, or of a port with a
       flush waiting or running
     - Nothing more
   * - A hot reset followed by the link going down
     - The second request joins the first if it is still waiting or
       running, and otherwise runs a further flush
   * - A release while SEQUENCE_ACTIVE is 1
     - Ignored
   * - A release and a new containment request reaching the sequencer in one
       cycle
     - The release takes effect and the request contains the port again,
       with a new sequence. An error reaches the sequencer one cycle after it
       reaches ``err``, while a release strobe reaches it in the cycle it
       leaves ``wk_cfg``
   * - An upset in one copy of the contained state
     - Outvoted and resynchronized in the next cycle, reported on
       ``upset[p]`` and as ERR_CORR_INTERNAL at port p. No sequence starts
       and no release happens
   * - A counter event and its clearing write in one cycle
     - The counter reads the events of that cycle afterwards

Discard counters
----------------

Each counter of each port adds, every cycle, the number of sources that
report that port and counter. DISCARD_REPLAY of port p also adds the count on
``replay_drop[p]``. The sources are registered, counted and then added, so a
report takes three cycles to reach the register. Counters
saturate at FFFF_FFFFh. ``wk_contain_if.discard_pulse`` carries neither the
port nor the class of a discard, so the unit does not use it.

Peer request table
------------------

``wk_peer_table`` keeps the non-posted requests that root-port inputs have
forwarded to one root port, so that containment can answer those already sent
on the link. One instance sits in each ``wk_root_port``. It has 32 entries in
flops. An entry holds the UR completion of its request, built when the request
arrives with the rules of the flush conversion (status UR, completer ID of
root port p, TC and attributes, requester ID, tag, byte count and lower
address), the input the request came from and the tick count at its arrival.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Port
     - Direction
     - Use
   * - ``enter_valid[2]``, ``enter_hdr[2]``, ``enter_src``
     - in
     - First beats of peer requests arriving at output p, one per crossbar
       lane, and their input. The entries are valid from the next cycle
   * - ``leave_valid[2]``, ``leave_hdr[2]``
     - in
     - First beats of completions leaving input p across the crossbar, one per
       lane
   * - ``leave_start``, ``leave_dest``, ``leave_cell[2]``, ``leave_uerr[2]``
     - in
     - Beat 0 of each grant of input p, its output and the lanes that carry
       cells, and the uncorrectable flag of every beat of both lanes
   * - ``drop_valid``, ``keep_valid``, ``verdict_hdr``, ``keep_dest``
     - in
     - First beat of a completion at its commit in input p, which input p
       discards or finds no cell for (``drop_valid``), or queues toward
       ``keep_dest`` (``keep_valid``), one per cycle at most
   * - ``flushed_valid``, ``flushed_port``
     - in
     - End of a flush of input p's queues toward another port
   * - ``rsv_valid``, ``rsv_count``, ``ret_valid``, ``ret_count``,
       ``rsv_clear``
     - in
     - Entries reserved at revalidation with the header credits of the
       requests of a unit, returned when the unit completes or is dropped, and
       all returned at once
   * - ``free``
     - out
     - 32 less the entries in use and the entries reserved, at least 0,
       registered
   * - ``tick``, ``age_limit``
     - in
     - Ticks of the completion tracker's time base, and the age limit in ticks
       (0 turns ageing off)
   * - ``aged_valid``, ``aged_requester``, ``aged_tag``
     - out
     - An entry freed by ageing, one cycle after it was freed
   * - ``requester_reset[8]``
     - in
     - ``flushing`` of every root port, the level that orphans the entries of
       requests from that input
   * - ``ido_cpl_en[8]``
     - in
     - IDO Completion Enable of every root port
   * - ``answer``, ``answer_done``
     - in, out
     - Answer every entry while ``answer`` is held. ``answer_done`` rises when
       the last entry has been offered and falls with ``answer``
   * - ``cpl_out``
     - ``wk_tlp_if.src``
     - One-beat UR completions of 12 bytes, with ``meta.dest`` set to the
       input the request came from and class CPL. IDO is set only when the
       request had it and ``ido_cpl_en`` of that input is set as the answer
       is offered
   * - ``answer_dropped``
     - out
     - An orphaned entry freed by the answers without a completion, one per
       cycle at most
   * - ``overflow``
     - out
     - A request arrived with every entry in use, which reservation prevents

Two requests arriving in one cycle take the lowest and the highest free
entry. A completion ends the request with its requester ID and tag when it is
final: its status is not SC, it carries no data, or its payload bytes (length
in dwords times 4, less bits 1:0 of its lower address) reach its byte count.
The completion is registered and matched against every entry in the next
cycle. A completion of one cell (its 12-byte header, payload and digest fit
in 64 bytes) frees the entry at once, two cycles after its first beat leaves.
A final completion on ``drop_valid`` is registered and matched the same way
and frees its entry two cycles after it is reported, except while ``answer``
is held. A final completion on ``keep_valid`` marks its entry as queued
toward ``keep_dest``. ``flushed_valid`` for a port frees every entry marked
toward it two cycles later, because the flush has discarded those
completions, including one with part of its cells across. Every mark is
cleared, and none is set, while the registered ``requester_reset`` bit of
port p is high, because input p's own flush loses its queue and those
requests must be answered. A completion that matches no entry changes
nothing.

A successful completion that is not final updates its entry instead. Its
Byte Count less its payload bytes becomes the entry's Byte Count, and its
Lower Address plus its payload bytes, modulo 128, becomes the entry's Lower
Address. The update is made only when it lowers the entry's Byte Count,
because the last cell of a long completion can share a grant with a later
one-cell completion of the same request, which is matched first. A non-final
completion on ``drop_valid`` or ``keep_valid`` changes nothing.

A longer completion starts on a cell boundary and shares no cell, but input p
can send grants to other outputs between its cells, so its remaining cells
are followed per output. At beat 0 of each later grant to that output the
remaining cell count drops by the cells of the grant, lane 0 first. A final
completion marks its entry as closing, and the entry is freed at beat 3 of the
grant that carries the last cell, unless a beat of any of its cells carried an
uncorrectable flag, in which case the entry stays and loses its closing mark.
A non-final completion updates its entry at the same beat under the same
condition, provided the entry has not been freed since its first cell left.
``flushed_valid`` for an output drops the count kept for it and the closing
mark of its entry, because the flush has discarded the rest of the cells. A
closing entry takes no other completion and does not age. Raising ``answer`` drops
every closing mark and every count, because input p has been reinitialized by
then and the rest of the cells never cross. The entry is then answered like
any other.

``wk_root_port`` finds the grants of input p by delaying the crossbar
matching (``wk_xbar_cfg_if``) by the same four cycles as the crossbar, so
``leave_start`` falls on the cycle in which beat 0 of the granted cells is on
``from_input``.

A sweep visits one entry per cycle. An entry whose age in ticks has reached
``age_limit`` is freed when visited and reported on ``aged_*``, unless a
final completion frees it in the same cycle or it is closing. An entry is therefore
freed within 32 cycles of reaching its limit when no completion is crossing.
Ageing stops while ``answer`` is held.

While ``answer`` is held the table offers its entries in index order on
``cpl_out``, one per accepted beat, and frees each one as it is taken. An
entry that a completion frees before it is offered is skipped.

Each entry has an orphan mark. ``requester_reset`` is registered, and every
cycle each held entry compares its input with the registered bits and sets
its mark when the bit of its input is high. A request written while the
registered bit of its input is high gets its mark with its entry. The mark
stays until the entry is freed and changes nothing else, so an orphaned entry
is still freed by its final completion and by ageing. The answers free an
orphaned entry in the cycle they reach it, without offering it on ``cpl_out``,
and pulse ``answer_dropped``. The rule and the choice of the level are given in
the port reset section of `Errors and containment <errors.rst>`_.

An entry reserved and then written is counted twice until its unit completes,
which only lowers ``free``. Because every request from a root-port input is
reserved before it crosses, ``free`` never lets the entries in use exceed 32.

``wk_root_port`` connects the table as follows.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Table port
     - Source
   * - ``enter_*``
     - The crossbar output of port p (``to_output``). A start beat without an
       uncorrectable or kill flag from inputs 0 to 7 that is neither a
       message, a memory write nor a completion
   * - ``leave_valid``, ``leave_hdr``
     - The crossbar input of port p (``from_input``). A completion start beat
       without an uncorrectable flag
   * - ``leave_start``, ``leave_dest``
     - The crossbar matching of input p, delayed four cycles
   * - ``drop_valid``, ``keep_valid``, ``verdict_hdr``, ``keep_dest``
     - ``cpl_drop``, ``cpl_keep``, ``cpl_hdr`` and ``cpl_dest`` of input p
       (``wk_voq``)
   * - ``flushed_valid``, ``flushed_port``
     - ``flushed_valid`` and ``flushed_port`` of input p
   * - ``ido_cpl_en``
     - ``ido_cpl_en`` of ``route``, one bit per root port
   * - ``leave_cell``, ``leave_uerr``
     - ``from_input.cell_valid`` and ``from_input.uerr``
   * - ``rsv_*``
     - The grant's reservation at the egress ledger (``credit.rsv_*``) for
       class NP from inputs 0 to 7, counting the header credits of both cells
   * - ``ret_*``, ``rsv_clear``
     - The egress reservation queue's returns of class NP for inputs 0 to 7,
       and the ledger clear of step 3
   * - ``free``
     - ``peer_np`` of ``wk_credit_if``, the partner's NP credit with its
       header count lowered to ``free``. Root-port inputs take it in head
       selection and revalidation, and the host input takes ``avail``
   * - ``tick``
     - ``time_tick`` of ``wk_cpl_tracker``, and PEER_AGE_LIMIT
   * - ``requester_reset``
     - ``flushing`` of ``wk_contain``, all eight bits
   * - ``answer``
     - ``answer_valid`` with ``answer_port`` equal to p
   * - ``cpl_out``
     - Multiplexed into input p behind the ingress, which is closed while the
       table answers. Each accepted answer is counted in DISCARD_NONPOSTED of
       port p through the port's message-drop discard source
   * - ``answer_dropped``
     - Counted in DISCARD_NONPOSTED of port p like an accepted answer
   * - ``overflow``
     - ERR_UNCORR_INTERNAL of port p

The answers enter input p through the same path as the TLPs of the ingress,
and input p returns their credits to the ingress like any other. They never
took ingress credits, so ``wk_root_port`` counts the answers that have entered
input p since its last reinitialization (not the orphaned entries that were
dropped) and keeps that many completion header credits back from the returns before the ingress sees them. Without this, a
link that came back while answers were still queued would be advertised up to
32 completion headers that the input cannot hold.

Reset
-----

``rst_n`` clears the contained state, the queue, the running step, every
valid, the error status, the logs and the counters. A containment requested in
the first cycle after reset runs normally.

Verification
------------

The testbench in ``dv/contain`` stands in for the nine inputs, the nine outputs
and the completion tracker, each of which waits a random number of cycles,
reports a random number of discards of the flushed port through its own
discard source and then raises done. Some drop done with valid and others one
cycle later. A test can make one of them never answer one port's step, and
the stuck reassembly output can be told to finish once it is forced. The
testbench also stands in for the MSI side of ``wk_cfg``, and for the data link
layer of each root port, which reports the count that a test sets on
``replay_drop`` with the timing of the real one after link down, containment
or hot reset. An error model
written from the error chapter (``dv/contain/wk_contain_model_pkg.sv``)
predicts the status, the logs, the Device Status and PORT_ERROR events, the
contained state, REASON, FORCED, INCOMPLETE and the counters. A monitor keeps
the stage of every port and checks that a port takes each stage in order and
only when it waits for it, that no waiting port is passed over by more than
seven others, that REASM rises at least 63 cycles after the port's FLUSH, that each valid stays within its bound and ``reasm_force`` rises in
cycle 640 of REASM, that the step shown matches the handshake, that the
counters equal the model at PORT_CONTAINED, and that DISCARD_REPLAY equals the
model when a sequence ends. The bound checker
``wk_contain_chk`` asserts each valid rising with its done bits low and, short
of its bound, held until they are all high, no two stages of one port at
once, every valid within its stage bound, every sequence within eight times
the bound of steps 2 to 4, ``reasm_force`` only from cycle 640 of
REASM, the MSI request held until done, contained and flushing ports blocked,
DISCARD_REPLAY unchanged, apart from a clear, from the end of a sequence until
the port is next in DL_Active, and the state after reset.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Checks
   * - ``sequence``
     - Each port contained three times by an error or TRIGGER, contained
       within eight cycles, the full sequence with REASON and MSI, a repeated
       error and TRIGGER that start nothing, release
   * - ``mask_enable``
     - 400 cycles of one to three classes on one to three ports with random
       masks, severities, containment and reporting enables and headers,
       host port events, status and log clears, and a status bit set in the
       cycle of its clear
   * - ``tmr_upset``
     - An upset in each copy of each port's contained state, for a free and
       for a contained port
   * - ``release``
     - A release during the sequence is ignored, a release after it keeps the
       status, and a release meeting a new error contains the port again
   * - ``link_down_flush``
     - Port reset flushes with no containment or MSI, blocked and flushing
       while they run, link down of a contained port, several ports at once
   * - ``hot_reset_flush``
     - As above for Secondary Bus Reset, one flush for a hot reset and its
       link down, nothing when the bit falls or for a contained port
   * - ``two_ports``
     - Two ports contained in one cycle stop together and take FLUSH in
       turn, and a third port joins during their sequences
   * - ``bound_steps``
     - One unit never answers a port's FLUSH, REASM, TAGS or ANSWER stage,
       the REASM output once finishing when forced. Each stage ends at its
       bound and the port's sequence goes on, FORCED and INCOMPLETE are as
       predicted, and the next sequence clears them. The same for a port
       reset
   * - ``two_ports_stuck``
     - The first port's own reassembly output never answers (in half the
       rounds it finishes when forced), and a second port is contained zero
       to six cycles later. The second port takes FLUSH before the first
       one's REASM ends, the first port's steps 2 to 4 end within 6,088
       cycles and the second port's within that plus 704, and only the first
       port logs REASM in FORCED
   * - ``credit_stall_contain``
     - A stall event from any input contains its port with REASON 19, and is
       only recorded once its containment is disabled
   * - ``contain_during_flush``
     - A containment in the middle of a port reset flush, and at each cycle
       from the start of ANSWER to after its end
   * - ``discard_counts``
     - 2,000 cycles of up to 20 reports, half of them all on one port and
       counter, with clears
   * - ``reset_mid``
     - Reset at random points of running sequences, then TRIGGER in the first
       cycle after reset
   * - ``replay_drop``
     - Link down, hot reset and TRIGGER with 0, 1, 239 and 2048 TLPs left in
       the port's replay buffer, with the shortest sequences the stand-in
       units allow, then random counts and a second port going down in the
       same cycle. DISCARD_REPLAY equals the model when each sequence ends

``make test-contain`` runs these tests. Saturation of the discard counters is
not reached in this bench. It uses the same counter as the block registers,
whose saturation the ``cfg`` bench checks.

Peer table bench
~~~~~~~~~~~~~~~~

The testbench in ``dv/peer_table`` drives the table as revalidation,
reassembly and the send side of input p would: it reserves entries for a unit
of one to four requests of one input when ``free`` allows, enters the requests
on one or both lanes and returns the reservation. Completions leave in grants
of one or two cells of one output, four beats each, with grants to other
outputs between the cells of a long completion and, for some, an
uncorrectable flag on a beat after the header. A model written from this section
(``dv/peer_table/wk_peer_table_model_pkg.sv``) keeps the entries and the
reservations, predicts ``free`` every cycle, checks each aged entry against its
age and the sweep bound, and builds the expected UR completion of each request
from the PCI Express Base Specification independently of the RTL, with the
Byte Count and Lower Address that its non-final completions leave and the IDO
Completion Enable of its requester's port, which the bench draws at random. It also
drives ``requester_reset``, keeps from it the cycle from which each entry is
orphaned, fails a UR completion for an orphaned entry, and matches each
``answer_dropped`` pulse with an orphaned entry. The bound checker
``wk_peer_table_chk`` asserts that the table never overflows, that answers
appear only while asked for, that no completion is offered for an orphaned
entry, that only held entries carry a mark and that a mark stays until its
entry is freed.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Checks
   * - ``fill``
     - Eight reserved units of four fill the table to 32 with ``free`` at 0,
       then final completions free every entry
   * - ``age``
     - Entries older than the limit leave without a completion within one
       sweep, none earlier, and a limit of 0 keeps them
   * - ``answer``
     - Every entry answered once with its UR completion and input, with
       back-pressure and completions freeing entries before the answers
   * - ``random``
     - 300 units with completions of every kind, non-final completions that
       update their entries, completions dropped at the verdict, completions
       for no entry, ageing and reservation clears
   * - ``reset``
     - Reset with entries held, then a request in the first cycle after it
   * - ``long_cut``
     - Completions of two to nine cells stop in the middle, as a
       reinitialization of input p leaves them, and each of their requests is
       answered once. Completions that ended before the stop free their
       entries, and the table works on after the answers
   * - ``orphan_answer``
     - The level of one requester held for 1 to 200 cycles, and in half the
       rounds a one-cycle level of a second. Their entries are freed by the
       answers without a completion, one ``answer_dropped`` each, and the
       entries of a third requester and the others get their UR completion,
       with back-pressure
   * - ``orphan_enter``
     - Requests entered while their requester's level is high are orphaned.
       The level falls 0 to 6 cycles around the arrival of another unit,
       whose entries the model decides cycle by cycle, and a unit entered
       after the fall gets its UR completions
   * - ``orphan_complete``
     - Orphaned entries freed by short and long final completions are not
       dropped again, and the rest are dropped by the answers
   * - ``orphan_age``
     - Orphaned entries age out and are logged like any other, and none is
       dropped outside the answers
   * - ``orphan_random``
     - 400 units with completions, ageing and answers, while one random
       requester level flips about every 30 cycles, during the answers too
   * - ``drop_free``
     - With ageing off, eight requests of port 2, whose level then stays
       high, are freed by final completions on ``drop_valid``, and a
       non-final one frees nothing. All 32 requests of port 6 then enter, and the
       answers count each of them once and none of port 2
   * - ``partial_read``
     - A read of 400 bytes at offset 17h receives 41 bytes in one cell and
       192 bytes in four. Its answer carries Byte Count 167 and Lower Address
       00h, or 359 and 40h when a beat of the second completion is flagged
   * - ``answer_ido``
     - Requests with IDO from every root port, IDO Completion Enable set on
       ports 0 to 3 only. The answers to ports 0 to 3 carry IDO and the
       others do not
   * - ``flush_free``
     - Final completions toward port 4 reported as queued, some crossing and
       a long one cut after a grant, then the end of a flush toward port 4.
       Every entry of port 4 is freed, and a later long completion toward
       port 4 frees its own entry. Completions of port 1 queued before input
       p's own flush leave their entries to the answers

Scrubber bench
~~~~~~~~~~~~~~

``dv/scrub`` checks ``wk_scrub`` with four stand-in memories of 512, 512, 256
and 128 words that follow the scrub port protocol of `Primitives
<prim.rst>`_, with random functional traffic and injected errors.

.. list-table::
   :header-rows: 1
   :widths: 22 60 18

   * - Test
     - Checks
     - Result
   * - ``pacing``
     - At 75% functional load over 2^20 + 150,000 cycles, every word is
       scrubbed within 2^20 cycles and SCRUB_PASSES advances in every window
       of 2^20 cycles. No request while scrubbing is disabled
     - Passes
   * - ``pass_count``
     - Passes counted by a model of the pass rule over 700,000 cycles
     - Passes
   * - ``ecc_count``
     - Scrub and functional errors of different memories in one cycle, both
       counters and SCRUB_UNCORRECTABLE events
     - Passes
   * - ``ecc_last``
     - ECC_LAST holds an event of the last cycle with events, its VALID
       clear, and an event in the cycle of the clear
     - Passes
   * - ``upset_log``
     - Several sources and groups in one cycle, UPSET_COUNT, UPSET_STATUS,
       UPSET_LAST and their clears, an upset in the cycle of its clear
     - Passes
   * - ``reset_mid``
     - Reset in mid-scrub clears every log and counter, scrubbing resumes
     - Passes
   * - ``same_ram_events``
     - A scrub ack with a corrected word and a functional read error of the
       same memory in one cycle
     - Passes
   * - ``functional_address``
     - ECC_LAST of a functional read holds its word address
     - Passes

Timing
------

Each part was synthesized with Yosys and ABC against the ASAP7 RVT slow-corner
libraries at 2,604 ps and timed with OpenSTA, with 100 ps of input delay, an
ideal clock and no wire load. These are estimates before placement, and the
sign-off flows have not been run. The per-module figures for
``wk_contain_seq`` predate the overlapping stages and the step bounds.

The whole unit, with the block's 43 discard sources and the replay drop counts,
was synthesized with
``make synth SYNTH_TOP=wk_contain SYNTH_PARAMS="NUM_DISCARD_SRC 43"``: 30,940
cells and 4,624 um2, worst setup slack +1,305.3 ps (the increment of a
DISCARD_REPLAY counter, 43 sources and the drop count, 25 levels), +1,689 ps
on the sequencer's own paths (the stage of a port to STEP, 7 levels), and
worst hold slack +61.7 ps, with no multicycle path.

``wk_peer_table`` with the parameters of root port 0 was synthesized with
``make synth SYNTH_TOP=wk_peer_table``: 33,869 cells and 4,605 um2, worst
setup slack +523.4 ps (``age_limit`` through the age compare to ``free``, 34
levels), +1,324 ps between flops, +1,333 ps into the orphan marks, and worst
hold slack +61.7 ps.

.. list-table::
   :header-rows: 1
   :widths: 26 14 16 44

   * - Module
     - Cells
     - Worst slack
     - Worst path
   * - ``wk_contain_err``
     - 944
     - 820 ps
     - error inputs and controls to the PORT_ERROR register
   * - ``wk_contain_seq``
     - 608
     - 2,029 ps
     - registered done bits to the step state
   * - ``wk_contain_count``, 25 sources
     - 13,537
     - 1,398 ps
     - port and counter match, 25-input count
