Link partner models
===================

Each root port of the top-level bench faces a link partner built from three
testbench modules in ``dv/bfm``: ``wk_lp_phy`` for the physical layer,
``wk_lp_dll`` for the device's data link layer and ``wk_lp_endpoint`` for its
transaction layer. The data link bench uses the first two. The modules share
their state through the package ``wk_lp_pkg``, which holds one ``wk_lp_port``
object (``lp[port]``) with the knobs and counts of a port's link and one
``wk_ep`` object (``ep[port]``) for its endpoint. Tests set the knobs
directly. The packet format, the LCRC and the DLLP encodings follow the
Interface specification, section "Link boundary", and cocotbext-pcie's ``Tlp``
and ``Dllp`` classes. The CRCs and packet builders are those of
``wk_tb_pkg``.

Physical layer
--------------

``wk_lp_phy`` sits on the flat link ports of one root port. It drives
``link_up``, ``link_rate`` and ``link_width`` and carries packets in both
directions. Each direction gains the lane rate times the lane count every
cycle and spends the bytes of each beat plus 2 bytes of framing per packet.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Rate
     - Bytes per lane and cycle
   * - Gen1
     - 0.651
   * - Gen2
     - 1.302
   * - Gen3
     - 2.564

Gen3 x4 therefore carries 10.26 bytes, or 0.64 full beats, per cycle.

The link carries the partner's packets back to back and never holds the
partner back. A beat is presented to the block once the link has carried its
bytes, so the model holds what the link has carried and the receive stream
has not yet presented, and it presents a beat in every cycle while it holds
one. The hold is bounded at 384 bytes (Interface specification, section
"Receive and transmit streams"). The packet that would take it past the
bound is lost together with every packet already on the link behind it, the
packets held whole are still presented, and the link retrains for 24 cycles
in which it carries nothing. An idle link banks the link time of one full beat
and its framing (18 bytes), so the first beat of a packet that reaches an idle
link is presented at once. The bank counts in the hold, so a run that starts
on an idle link reaches the bound a few packets earlier than one that follows
other traffic.

``tx_ready`` toward the block follows the same budget, and packets from the
block are passed on whole. A packet that ends with ``tx_nullify`` is marked
nullified. The model reports an error when ``tx_valid`` falls inside a packet,
when a stalled beat changes, when ``tx_nbytes`` is out of range or when a byte
beyond it is not zero.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Knob of ``lp[port]``
     - Effect
   * - ``train``
     - The link trains while set, and goes down when it is cleared
   * - ``train_cycles``
     - Cycles from reset or link down to ``link_up`` (40)
   * - ``rate``, ``width``
     - Speed taken at the next training or retraining
   * - ``retrain_request``
     - Retrains once. ``link_up`` stays high and the link carries nothing in
       either direction for 24 cycles, then the new speed applies. Beats held
       behind the receive stream are still presented

``link_disable`` from the block takes the link down for as long as it is high,
and a ``link_retrain`` pulse retrains at the speed last set. Link downs and
retrains are counted in ``link_downs`` and ``retrains``. ``rx_hold_peak`` is
the largest hold in thousandths of a byte. It is taken before a lost packet
is removed, so it lies just above the bound after an overflow.
``rx_overflows`` counts the overflows of the bound, and ``rx_lost_tlps`` and
``rx_lost_dllps`` count the packets lost at them.

Data link layer
---------------

``wk_lp_dll`` assigns sequence numbers, appends the LCRC, keeps every
unacknowledged TLP for replay, answers with coalesced Acks and with Naks,
replays on a Nak or when its replay timer expires, and runs FC_INIT1, FC_INIT2
and UpdateFC for VC0. It sends one packet whenever fewer than two wait in the
physical layer, in this order: Naks of a storm, a due Nak, a due Ack, InitFC,
UpdateFC, then a replayed or new TLP. A new TLP goes out only within the
credits the block advertised. The model reports an error when the block
advertises other credits than the Interface specification gives, sends a TLP
beyond the partner's credits, repeats a sequence number with other bytes, or
acknowledges outside the unacknowledged range.

Received credits are returned when the TLP is taken and reported in an UpdateFC
of the class once a quarter of its advertised headers or data are owed, and
every ``update_period`` cycles otherwise.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Knob of ``lp[port]``
     - Effect
   * - ``adv_hdr[3]``, ``adv_data[3]``
     - Credits advertised by class (posted, non-posted, completion) at the
       next initialization, 0 for infinite (64 and 512)
   * - ``hold_updates[3]``
     - Credits of the class are kept back while set
   * - ``update_period``
     - Cycles between periodic UpdateFCs (64)
   * - ``ack_delay``, ``hold_acks``
     - Cycles from a received TLP to its Ack (32), and Acks held back
   * - ``replay_timeout``
     - Replay timer in cycles (4000)
   * - ``corrupt_tx``, ``corrupt_tx_pct``
     - New TLPs sent with one LCRC bit flipped, by count or percentage. The
       replay carries the right LCRC
   * - ``nullify_tx``, ``nullify_tx_pct``
     - TLPs sent with the complement of their LCRC. The sequence number is not
       used up and the TLP is sent again
   * - ``corrupt_rx``
     - Good TLPs from the block treated as bad and Nakked
   * - ``drop_dllp_pct``, ``dup_dllp_pct``
     - Acks, Naks and UpdateFCs dropped or sent twice
   * - ``bad_dllp_crc``, ``bad_dllp_pct``
     - DLLPs sent with a damaged CRC, by count or percentage
   * - ``nak_storm``
     - Naks for the last good sequence number, ahead of everything else
   * - ``hold_init``
     - InitFC DLLPs held back

The counts ``tlps_sent``, ``tlps_replayed``, ``tlps_received``,
``duplicates_received``, ``naks_received``, ``naks_sent``, ``acks_received``,
``nullified_received`` and ``updates_received`` are read by the tests. TLPs
sent and received are also logged for the reference model, and the TLPs still
unacknowledged at a link down are logged as lost.

Endpoint
--------

``wk_lp_endpoint`` is one function with a 64 KB memory BAR0 and a 1 MB BAR2
over a byte memory. A memory write inside a BAR is stored with its byte
enables. A memory read inside a BAR is answered in completions that end on
64-byte boundaries and carry at most the MPS of its Device Control register
(128 bytes after reset). A read outside the BARs gets a UR completion.
Configuration requests of type 0 to device 0 read and write its
configuration space, and the bus number is taken from them. Completions for
its own reads are checked for requester ID, byte count and lower address.
A link down ends the requests in flight with a failed status and drops every
TLP that was not yet handed to the data link layer, answers included, as a
device's transaction layer loses what it had not sent when its link goes
down. TLPs issued while the link is down wait for it to return.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Method or knob of ``ep[port]``
     - Effect
   * - ``mem_write(addr, payload)``
     - Memory writes cut at the MPS and at 4 KB
   * - ``mem_read(addr, count)``
     - One memory read, returned as a ``wk_ep_req`` that is marked done with
       its data and status
   * - ``send_message(code, route, dest)``, ``send_raw(tlp)``
     - A message, or any TLP as given
   * - ``cpl_delay``, ``late_cpl``
     - Cycles by which completions are held back
   * - ``drop_requests``
     - Reads and configuration requests are taken and never answered

Self-test
---------

The partner bench (``make test-partner``) joins the three models of root port
2 to a root port side written in the bench from the Base Specification. That
side has its own bit-serial LCRC and DLLP CRC, its own sequence numbers,
replay buffer, Ack and Nak rules, flow-control initialization and credit
accounting, and an image of every byte it wrote into the endpoint. It answers
the endpoint's reads from its own memory in completions cut at 64-byte
boundaries.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Test
     - Checks
   * - ``crc``
     - The bench's CRCs against the Base Specification's examples (14 zero
       bytes, D1BB79C7h, and the DLLP CRCs of Ack 0, InitFC1-P and a Nak), then
       the models' TLP and DLLP packets of 300 random inputs, nullified ones
       included, against the bench's own packets
   * - ``traffic``
     - Training at Gen3 x4 and the advertised credits, then writes and reads
       both ways with every byte compared, the completion fields of every
       endpoint answer, and no replay, Nak or damaged packet. Every credit the
       partner took is returned when the link is idle
   * - ``faults``
     - Three bad LCRCs, two nullified and two duplicated TLPs from the block
       are seen as such by the partner. A Nak of the last two TLPs replays
       exactly those, bit for bit, and with Acks withheld a 500-cycle replay
       timer replays them twice in 1100 cycles. Three bad LCRCs, two
       nullified TLPs, two bad DLLP CRCs and a storm of four Naks from the
       partner are each seen exactly. Traffic with 10% of the DLLPs dropped
       or repeated still completes with every byte right
   * - ``link``
     - A retrain to Gen2 x2 under traffic keeps ``link_up`` high and takes
       effect after at least 20 cycles, in which the partner presents at
       most the 384 bytes it held, in consecutive cycles, and then nothing.
       ``link_disable`` takes the link and the data link layer down within 4
       cycles, and the link trains again at Gen3 x4 when it is released
   * - ``credits``
     - With the block's UpdateFCs held, exactly 64 of 80 reads arrive, and the
       rest follow the next UpdateFC. With 4 posted header credits and the
       partner's updates held, a fifth write raises exactly one credit error
       in the partner
   * - ``pace``
     - Bytes per cycle in both directions at Gen1 x1, Gen2 x1 and Gen3 x4,
       framing included, between 90% and 101% of the lane rate
