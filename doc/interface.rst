Interface specification
=======================

Wicklow-RC is a PCI Express root complex with eight root ports (ports 0 to 7)
and one host port (port 8). Each root port ends at its data link layer, where
a physical layer model presents a framed stream of 128-bit beats. The host
port is an AXI4 subordinate that takes CPU memory and configuration requests
and an AXI4 manager that carries inbound DMA and MSI writes to host memory.
This chapter specifies everything that can be seen at the ports of ``wk_rc``.
The transaction-level reference model and the tests are written from it, and
where the RTL and this chapter disagree, this chapter decides which one is
fixed.

Packet formats, sequence numbers, CRCs, flow control and the ordering rules
follow the PCI Express Base Specification, Revision 4.0. Where cocotbext-pcie's
``Tlp`` and ``Dllp`` classes define an encoding, they are the authority. Error
classes, containment and the discard counters are specified in
`Errors and containment <errors.rst>`_.

Ports
-----

All signals are synchronous to ``clk``. Signals of the link group are arrays
with one entry per root port, and entry p belongs to root port p. The types
``wk_rate_e``, ``wk_width_e`` and ``wk_pkt_e`` are defined in ``wk_pkg``.

.. list-table:: Clock, reset and interrupts
   :header-rows: 1
   :widths: 18 8 10 64

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock, 384 MHz
   * - ``rst_n``
     - in
     - 1
     - Block reset, synchronous, active low
   * - ``intx``
     - out
     - 4
     - INTA to INTD (bit 0 is INTA), the OR of the root ports' virtual wires
   * - ``irq``
     - out
     - 1
     - Block interrupt, a level

.. list-table:: Link group, entry p for root port p
   :header-rows: 1
   :widths: 18 8 10 64

   * - Port
     - Dir
     - Width
     - Description
   * - ``link_up[p]``
     - in
     - 1
     - The link has trained. Rate and width are valid while it is high
   * - ``link_rate[p]``
     - in
     - ``wk_rate_e``
     - Negotiated rate (Gen1, Gen2 or Gen3)
   * - ``link_width[p]``
     - in
     - ``wk_width_e``
     - Negotiated width (x1, x2 or x4)
   * - ``link_disable[p]``
     - out
     - 1
     - Level request to disable the link
   * - ``link_retrain[p]``
     - out
     - 1
     - One-cycle request to retrain the link
   * - ``rx_valid[p]``
     - in
     - 1
     - Receive beat valid. There is no ready
   * - ``rx_data[p]``
     - in
     - 128
     - Receive beat, byte k in bits [8k+7:8k]
   * - ``rx_sop[p]``, ``rx_eop[p]``
     - in
     - 1
     - First and last beat of a packet
   * - ``rx_type[p]``
     - in
     - ``wk_pkt_e``
     - Packet type (``PKT_TLP`` or ``PKT_DLLP``)
   * - ``rx_nbytes[p]``
     - in
     - 5
     - Valid bytes in the last beat, 1 to 16
   * - ``tx_valid[p]``
     - out
     - 1
     - Transmit beat valid
   * - ``tx_ready[p]``
     - in
     - 1
     - The physical layer takes the beat
   * - ``tx_data[p]``, ``tx_sop[p]``, ``tx_eop[p]``, ``tx_type[p]``, ``tx_nbytes[p]``
     - out
     - as receive
     - Transmit beat, with the same meaning as on receive
   * - ``tx_nullify[p]``
     - out
     - 1
     - On the last beat of a TLP packet, end the TLP nullified

.. list-table:: AXI4 subordinate for CPU requests
   :header-rows: 1
   :widths: 18 8 10 64

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_axi_awid``, ``s_axi_arid``, ``s_axi_bid``, ``s_axi_rid``
     - in, in, out, out
     - 8
     - Transaction ID
   * - ``s_axi_awaddr``, ``s_axi_araddr``
     - in
     - 64
     - Byte address
   * - ``s_axi_awlen``, ``s_axi_arlen``
     - in
     - 8
     - Beats minus one
   * - ``s_axi_awsize``, ``s_axi_arsize``
     - in
     - 3
     - Bytes per beat, log2, at most 4
   * - ``s_axi_awburst``, ``s_axi_arburst``
     - in
     - 2
     - FIXED (0), INCR (1) or WRAP (2)
   * - ``s_axi_wdata``, ``s_axi_rdata``
     - in, out
     - 128
     - Data, byte lane k at address offset k within the 16-byte beat
   * - ``s_axi_wstrb``
     - in
     - 16
     - Write strobes
   * - ``s_axi_wlast``, ``s_axi_rlast``
     - in, out
     - 1
     - Last beat of a burst
   * - ``s_axi_bresp``, ``s_axi_rresp``
     - out
     - 2
     - OKAY (0), SLVERR (2) or DECERR (3)
   * - ``s_axi_*valid``, ``s_axi_*ready``
     - 
     - 1
     - Handshake of each channel

.. list-table:: AXI4 manager for DMA and MSI
   :header-rows: 1
   :widths: 18 8 10 64

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_axi_awid``, ``m_axi_arid``, ``m_axi_bid``, ``m_axi_rid``
     - out, out, in, in
     - 5
     - Transaction ID
   * - ``m_axi_awaddr``, ``m_axi_araddr``
     - out
     - 64
     - Byte address, a multiple of 16
   * - ``m_axi_awlen``, ``m_axi_arlen``
     - out
     - 8
     - Beats minus one
   * - ``m_axi_awsize``, ``m_axi_arsize``
     - out
     - 3
     - Always 4 (16 bytes per beat)
   * - ``m_axi_awburst``, ``m_axi_arburst``
     - out
     - 2
     - Always INCR
   * - ``m_axi_wdata``, ``m_axi_wstrb``, ``m_axi_wlast``
     - out
     - 128, 16, 1
     - Write data, strobes and last beat
   * - ``m_axi_rdata``, ``m_axi_rlast``
     - in
     - 128, 1
     - Read data and last beat
   * - ``m_axi_bresp``, ``m_axi_rresp``
     - in
     - 2
     - Response
   * - ``m_axi_*valid``, ``m_axi_*ready``
     - 
     - 1
     - Handshake of each channel

Clocking, reset and initialization
----------------------------------

The block has one clock. ``rst_n`` is sampled on the rising edge of ``clk``
and resets the whole block. After ``rst_n`` rises the block initializes its
queue memories for at most ``INIT_CYCLES`` = 1024 cycles. While ``rst_n`` is
low and until initialization ends:

* ``s_axi_awready``, ``s_axi_wready`` and ``s_axi_arready`` are low, and
  ``s_axi_bvalid`` and ``s_axi_rvalid`` are low.
* All ``m_axi`` valid outputs are low, and ``m_axi_bready`` and
  ``m_axi_rready`` are low.
* The receive streams are ignored. ``tx_valid`` and ``link_retrain`` are
  low, and every ``link_disable`` is high.
* ``intx`` and ``irq`` are low.

Initialization writes every word of every SRAM once with zero data and valid
check bits, so that no scrub or functional read after a reset finds an error
in a word that was never written. All memories are written in parallel, and
the largest has 512 words, so initialization ends about 515 cycles after
``rst_n`` rises. Until it ends
each ``link_up`` is treated as low. When initialization ends the AXI channels
work normally. Each AXI channel opens when the memories behind it are
initialized, so the channels may open a few cycles apart, all within
INIT_CYCLES. A block
reset keeps nothing. An AXI transaction that is outstanding at either AXI port
when ``rst_n`` falls gets no response, so the CPU model and the AXI memory must
be reset together with the block. The resets of a single root port are
described in `Resets`_.

The link partners are not reset with the block. Instead the block takes every
link down, which resets the partner's side as a hot reset does. Each
``link_disable`` rises in the first cycle after a clock edge at which
``rst_n`` is low and stays high for LINK_RESET_CYCLES = 8192 cycles (21.3 us)
after the first edge at which ``rst_n`` is high again. The physical layer must
take ``link_up`` low within that time. The testbench model does so in the next
cycle, and an LTSSM directed to disable the link normally passes through
Recovery into Disabled within a few microseconds at any rate. After
``link_disable`` falls the link trains again, and each root port starts
flow-control initialization when its ``link_up`` is high. Its first TLP
carries sequence number 0.

A packet in transmission when ``rst_n`` falls is abandoned. ``tx_valid`` falls
in the same cycle in which ``link_disable`` rises, so the physical layer drops
the partial packet under the rule of `Receive and transmit streams`_. The TLP
is lost with the rest of the replay buffer.

Link boundary
-------------

Packets and beats
~~~~~~~~~~~~~~~~~

A packet is a TLP packet or a DLLP packet carried in 128-bit beats. Byte 0 of a
packet is byte 0 of its first beat, and each packet starts on a new beat. The
first beat has ``sop`` set and the last has ``eop`` set, and a one-beat packet
has both. On the last beat ``nbytes`` gives the number of valid bytes (1 to
16). All other beats are full, and ``nbytes`` is ignored on them. ``type`` is
constant through a packet. Bytes beyond ``nbytes`` are ignored on
receive and driven as zero on transmit.

.. list-table:: TLP packet of a TLP of L bytes
   :header-rows: 1
   :widths: 20 80

   * - Bytes
     - Content
   * - 0
     - Bits 7:4 zero, bits 3:0 sequence number bits 11:8
   * - 1
     - Sequence number bits 7:0
   * - 2 to L+1
     - The TLP: header, payload and digest in transmission order, so byte 2 holds
       Fmt and Type. Payload bytes are in address order
   * - L+2 to L+5
     - LCRC, least significant byte first

The LCRC is the 32-bit CRC of the PCI Express Base Specification, section
3.6.2.1, taken over the two sequence bytes and the TLP. Its value equals the
CRC-32 that zlib's ``crc32`` returns for the same bytes, and its least
significant byte is sent first. For example, sequence number 0 followed by a
12-byte header of zeros gives the LCRC bytes C7h 79h BBh D1h.

A DLLP packet is six bytes. Bytes 0 to 3 are the DLLP as cocotbext-pcie's
``Dllp.pack`` gives it, with the DLLP type in byte 0. Bytes 4 and 5 are the
CRC-16 as ``Dllp.pack_crc`` gives it, least significant byte first. An Ack with
sequence number 0 (bytes 00h 00h 00h 00h) has CRC bytes B3h 62h.

Receive and transmit streams
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``rx_valid`` marks a beat, and the block takes each beat presented, in every
cycle if need be. The physical layer passes on what the link delivers and
cannot hold its link partner back. Because each packet starts a beat, the
stream carries a DLLP in one cycle and a 12-byte TLP in two, while a Gen3 x4
link delivers them in 0.78 and 1.95 cycles (8 and 20 bytes at 10.26 bytes per
cycle). The physical layer therefore holds the link data that it has received
and not yet presented, at most 384 bytes counted with 2 bytes of framing per
packet, and presents a beat in every cycle while it holds a whole beat or the
end of a packet. Idle cycles, also between the beats of one packet, appear only
when it holds neither. A run of packets back to back at Gen3 x4 fills the hold
by about 2.3 bytes for each DLLP and 0.5 bytes for each 12-byte TLP, and every
TLP of 16 bytes or more drains it, so the hold reaches its bound only after
about 160 DLLPs or 700 TLPs of 12 bytes with nothing longer between them.

The packet that would take the hold past 384 bytes is lost, with every packet
after it that the link delivers before the physical layer has retrained the
link, as after a receiver error. The packets held whole are still presented.
The data link layer then finds the next TLP ahead of NEXT_RCV_SEQ and sends a
Nak, or the partner's replay timer expires when no TLP follows, so the partner
replays the lost TLPs. It sends lost DLLPs again in its own time.

A beat with ``rx_sop`` set while a
packet is still open ends the open packet, which is dropped as a bad TLP or a
bad DLLP. The receive stream of a port is ignored while the port is in
DL_Inactive.

A transmit beat is transferred in a cycle in which ``tx_valid`` and
``tx_ready`` are both high. While ``tx_valid`` is high and ``tx_ready`` is
low, all transmit outputs hold their values. Once the first beat of a packet is
transferred, ``tx_valid`` stays high until its last beat is transferred, so
the physical layer never runs short inside a packet. The one exception is a
rise of ``link_disable`` or a fall of ``link_up``, which abandons the packet in
transmission. ``tx_valid`` may then fall before the last beat, and the
physical layer drops the partial packet. The block accepts any
pattern on ``tx_ready``. The physical layer model raises it at the pace of the
negotiated rate and width (see `Performance`_).

``tx_nullify`` is only meaningful on the last beat of a TLP packet. When it is
set the physical layer ends the TLP with EDB and the link partner discards it.
The block nullifies a TLP in two cases.

* An uncorrectable memory error is found after its transmission has started.
  The TLP does not use up its sequence number, so the next TLP carries the
  same number, and it is not kept for replay. A whole packet nullified this
  way carries the complement of the LCRC of its bytes.
* The transaction layer has not delivered the next beat of a new TLP when the
  physical layer takes the beat before it. The packet is cut short with a
  closing beat of 16 zero bytes. The TLP keeps its sequence number and is
  written whole into the replay buffer, and the next replay sends it. That
  replay follows from the partner's Nak of the next TLP or from the replay
  timer.

The boundary has no receive nullify flag. A link partner nullifies a TLP by
sending it with the bitwise complement of its correct LCRC. The block discards
such a TLP without a Nak and without an error, and its sequence state is not
changed.

Link control
~~~~~~~~~~~~

While ``link_up[p]`` is low, root port p is in DL_Inactive. ``link_rate[p]``
and ``link_width[p]`` are sampled while ``link_up[p]`` is high. They may change
while the link stays up, which is how the model retrains to a new width under
traffic. A change updates Link Status and the Ack latency limit of the port and
leaves the data link layer state alone.

``link_disable[p]`` is high while any of the following holds:

* root port p is contained,
* Link Disable (Link Control bit 4) of root port p is set,
* Secondary Bus Reset (Bridge Control bit 6) of root port p is set,
* the block is in reset or has left it less than LINK_RESET_CYCLES cycles
  ago (see `Clocking, reset and initialization`_).

The model takes ``link_up[p]`` low while ``link_disable[p]`` is high and may
train the link again after it falls. Because the boundary has no hot reset
signal, a hot reset or a block reset reaches the link partner as a disabled
link, which resets the partner's side.

``link_retrain[p]`` is a one-cycle pulse raised when software writes 1 to
Retrain Link (Link Control bit 5) while ``link_up[p]`` is high, and when
REPLAY_NUM rolls over. The model
then retrains, possibly to another rate or width, and ``link_up[p]`` may stay
high.

A fall of ``link_up[p]`` while the port is in DL_Active and
``link_disable[p]`` is low is a surprise down (ERR_SURPRISE_DOWN). A fall while
``link_disable[p]`` is high is expected and raises no error.

Data link layer
---------------

Link states
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - State
     - Entered when
   * - DL_Inactive
     - ``link_up`` is low, ``link_disable`` is high, or the block is in reset
   * - DL_Init
     - ``link_up`` is high in DL_Inactive, none of the causes of
       ``link_disable`` holds, and the port reset flush has ended. It has two
       phases, FC_INIT1 and FC_INIT2
   * - DL_Active
     - In FC_INIT2, an InitFC2 or UpdateFC DLLP or a TLP with a good LCRC is
       received

On entry to DL_Inactive, NEXT_TRANSMIT_SEQ and NEXT_RCV_SEQ become 0 and
ACKD_SEQ becomes 4095. The replay buffer is emptied, and each TLP that held a
sequence number and was still unacknowledged is counted as a replay discard,
whether or not it had been transmitted whole. The replay discards
of one entry are counted together. DISCARD_REPLAY holds its final value from
the fifth cycle after the first cycle in which ``link_up[p]`` is low, or from
the fourth cycle after ``link_disable[p]`` rises, whichever comes first, and
so before the port reset or containment sequence of that event ends. The link
partner's credit limits are forgotten, the port's INTx virtual wires are
deasserted, and the port reset of `Resets`_ runs. Data Link Layer Link Active
(Link Status bit 13) is set while the port is in DL_Active and clear
otherwise. TLPs are transmitted only in DL_Active. Received TLPs are processed
in FC_INIT2 and DL_Active and ignored in the other states.

Flow-control initialization
~~~~~~~~~~~~~~~~~~~~~~~~~~~

In FC_INIT1 the block sends InitFC1-P, InitFC1-NP and InitFC1-Cpl for VC0, in
that order and back to back, and repeats the set every 256 cycles. When InitFC1
or InitFC2 DLLPs of all three types have been received it moves to FC_INIT2,
where it does the same with InitFC2. The values sent are the advertised credits
of `Credits advertised by a root port`_. A set in transmission is not completed
when the port moves to its next state.

The partner's limits of a class come from the first InitFC1 or InitFC2 of that
class. Later InitFC DLLPs are ignored. A header or data value of 0 means
infinite credits for that part of the class, as in the Base Specification.

Receiving TLPs
~~~~~~~~~~~~~~

Each received TLP packet is checked in this order, and the first rule that
applies decides its fate.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Condition
     - Action
   * - LCRC equal to the complement of the correct LCRC
     - Nullified TLP. Discarded, nothing else happens
   * - LCRC bad, or fewer than 18 bytes in the packet
     - Discarded. ERR_BAD_TLP, and a Nak is scheduled
   * - Sequence number equal to NEXT_RCV_SEQ
     - Accepted and passed to the transaction layer. NEXT_RCV_SEQ advances by
       one (modulo 4096) and the Nak-scheduled flag is cleared
   * - (NEXT_RCV_SEQ - seq) mod 4096 between 1 and 2048
     - Duplicate. Discarded, and an Ack is due at once
   * - Any other sequence number
     - Discarded. ERR_BAD_TLP, and a Nak is scheduled

A Nak is scheduled only when the Nak-scheduled flag is clear, and scheduling
sets the flag. A scheduled Nak replaces a pending Ack. An Ack or Nak carries
NEXT_RCV_SEQ - 1 (modulo 4096) as it stands when the DLLP is sent.

Acks are coalesced. When a TLP is accepted while no Ack is pending, the AckNak
latency timer starts, and the Ack becomes due when the timer reaches
``ACK_LIMIT``. A due Ack or Nak is sent as soon as the packet in transmission
ends, ahead of any other packet. ``ACK_LIMIT`` is ceil((MPS + 28) / B) + 16
cycles, where MPS is the port's Max Payload Size in bytes and B the link rate
in bytes per core cycle (per lane 0.651 at Gen1, 1.302 at Gen2 and 2.564 at
Gen3, times the width). This keeps it below the Base Specification's AckNak
latency limits.

.. list-table:: ACK_LIMIT in core cycles, by negotiated rate, width and MPS
   :header-rows: 1

   * - Rate and width
     - MPS 128
     - MPS 256
     - MPS 512
   * - Gen1 x1
     - 256
     - 453
     - 846
   * - Gen1 x2, Gen2 x1
     - 136
     - 235
     - 431
   * - Gen1 x4, Gen2 x2
     - 76
     - 126
     - 224
   * - Gen2 x4
     - 46
     - 71
     - 120
   * - Gen3 x1
     - 77
     - 127
     - 227
   * - Gen3 x2
     - 47
     - 72
     - 122
   * - Gen3 x4
     - 32
     - 44
     - 69

Transmitting TLPs
~~~~~~~~~~~~~~~~~

Each new TLP gets NEXT_TRANSMIT_SEQ, which then advances by one modulo 4096,
when the transaction layer has handed its last beat to the data link layer,
and is written into the replay buffer as it is transmitted, LCRC included. A
TLP can therefore hold its number before it has been transmitted whole. No
TLP takes a number while a numbered TLP has not started on the link, so at
most two TLPs hold a number without having been transmitted whole, one in
transmission and one behind it. The replay buffer holds 256 words of 32
bytes, and a TLP packet of S bytes takes ceil(S / 32) words. A new TLP waits
while the buffer lacks room for it or while 2048 TLPs are unacknowledged.

An Ack or Nak carrying sequence number s is valid when
((NEXT_TRANSMIT_SEQ - 1) - s) mod 4096 <= ((NEXT_TRANSMIT_SEQ - 1) - ACKD_SEQ)
mod 4096. ACKD_SEQ itself is valid, so Ack(ACKD_SEQ) does nothing and
Nak(ACKD_SEQ) replays all unacknowledged TLPs. An Ack or Nak that fails the
test is a data link protocol error (ERR_DL_PROTOCOL) and is otherwise ignored.

A valid Ack or Nak frees all TLPs up to and including s, sets ACKD_SEQ to s,
and resets REPLAY_NUM to 0 when it freed at least one TLP. A Nak then starts a
replay if any TLP is still unacknowledged.

A replay sends all unacknowledged TLPs again, from ACKD_SEQ + 1 to
NEXT_TRANSMIT_SEQ - 1 in sequence order across the wrap from 4095 to 0, each
packet bit for bit as first transmitted. It starts when the packet in
transmission ends, and after the new TLP whose first beat the data link layer
had already taken when the replay was requested. Other new TLPs wait until the
replay has ended. A Nak that
arrives during a replay restarts it from the new ACKD_SEQ + 1 once the packet
in transmission ends. An Ack that arrives during a replay removes the TLPs it
frees, and the replay continues with the oldest TLP still unacknowledged.

The replay timer runs while any transmitted TLP is unacknowledged. It starts
from zero when a TLP is transmitted while the timer is stopped, starts again
from zero when an Ack or Nak frees at least one TLP and when a replay begins,
and stops when nothing is left unacknowledged. The timer stops only when every
TLP that holds a sequence number is acknowledged, including one whose
transmission is held by ``tx_ready``. When it reaches
``REPLAY_LIMIT`` = 3 x ``ACK_LIMIT`` + 128 cycles, a replay is requested and
ERR_REPLAY_TIMEOUT is raised.

REPLAY_NUM is a 2-bit count. Each replay request increments it. A request that
finds REPLAY_NUM at 3 sets it to 0 instead, pulses ``link_retrain`` and raises
ERR_REPLAY_ROLLOVER, and the replay is still carried out.

A single-bit error found in a replay read is corrected and the TLP is replayed
unchanged (ERR_CORR_INTERNAL). A double-bit error means the TLP cannot be sent
again. Its packet is ended with ``tx_nullify`` and ERR_UNCORR_INTERNAL is
raised against the port, which contains the port when containment of that
class is enabled. A corrupted TLP is never sent with a freshly computed LCRC.
If containment of the class is disabled, the link makes no further progress
until software contains the port (CONTAIN_CONTROL) or takes the link down.

DLLPs
~~~~~

The block sends Ack, Nak, InitFC1, InitFC2 and UpdateFC DLLPs for VC0 and no
other kind. A DLLP is always a one-beat packet with ``tx_nbytes`` = 6, and it
is sent only between packets. When several packets are ready, the order is:

#. an Ack or Nak that is due,
#. InitFC DLLPs during DL_Init, and UpdateFC DLLPs,
#. TLPs. A new TLP already begun goes ahead of a replay, and no other new TLP
   starts while a replay runs.

Received Ack, Nak, InitFC1, InitFC2 and UpdateFC DLLPs of VC0 are processed. A
DLLP with a bad CRC, or a DLLP packet whose length is not 6 bytes, is discarded
and raises ERR_BAD_DLLP. Any other DLLP, including flow-control DLLPs of
other virtual channels, is discarded silently.

Credits advertised by a root port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each root port advertises the following credits for VC0, with no infinite
class. Completion credits are finite, unlike those of an ordinary root complex,
because completions travelling to peer ports occupy the same input store as
all other TLPs.

.. list-table::
   :header-rows: 1

   * - Class
     - Header credits
     - Data credits
     - Worst case, cells
     - Store pool, cells
   * - Posted (``ADV_PH``, ``ADV_PD``)
     - 64
     - 320
     - 205
     - 216 (``STORE_CELLS_P``)
   * - Non-posted (``ADV_NPH``, ``ADV_NPD``)
     - 64
     - 32
     - 64
     - 80 (``STORE_CELLS_NP``)
   * - Completion (``ADV_CPLH``, ``ADV_CPLD``)
     - 64
     - 320
     - 205
     - 216 (``STORE_CELLS_CPL``)

The credits are sized so that any sequence of TLPs that the credits allow fits
its pool of the 512-cell input store after the TLPs have been split (see
`Splitting`_) and each piece rounded up to whole 64-byte cells. A piece has its
own header of 12 or 16 bytes, so a split TLP takes more cells than it would
whole. A TLP with c data credits and a payload of L bytes (16c - 12 <= L <= 16c)
is taken at the worst of the following: whole with a digest,
ceil((20 + L) / 64) cells for a write and ceil((16 + L) / 64) for a
completion, or split at MPS 128, 256 or 512 from any DW-aligned start, the sum
over its pieces of ceil((16 + piece) / 64) cells for a write and
ceil((12 + piece) / 64) for a completion. For example, a 512-byte
write with a four-DW header that starts 4 bytes past a 128-byte boundary
becomes pieces of 124, 128, 128, 128 and 4 bytes and takes 13 cells for its 32
data credits, and a 144-byte write that starts 4 bytes before a boundary
becomes pieces of 4, 128 and 12 bytes and takes 5 cells for its 9 data credits.

The worst case column is the largest cell count over all sequences within the
header and data credits. For posted TLPs at PH 64 and PD 320 it is reached by
33 writes of 144 bytes cut into three pieces each (165 cells), 30 messages
without data (30 cells) and one write of 368 bytes (10 cells). Completions reach
the same count. PD is a multiple of 32, so that whole 512-byte writes use it
up exactly. A split TLP holds all its credits until its last piece leaves
the store, while the cells of its earlier pieces are freed as they leave, so
the count also bounds a store in which some pieces have already left.

A non-posted request takes one cell, because legal non-posted payloads are at
most 32 bytes and are never split. The non-posted pool keeps 16 cells over its
worst case for a request still arriving and for UR completions formed before
the rejected request's cells are freed.

Credits are returned when a TLP's cells leave the store or are discarded. The
pieces of a split TLP return exactly what the TLP consumed at the ingress, one
header credit and its data credits, together with the last piece. An
UpdateFC of the class, carrying CREDITS_ALLOCATED modulo 2^8 for headers and
2^12 for data with both scale fields zero, is sent no later than 256 cycles
after a return, apart from the time taken by the packet in transmission and by
higher-priority DLLPs. In DL_Active an UpdateFC of each class is also sent at
least once every 4096 cycles. When the block holds no TLP received from the
port, the last UpdateFC of each class advertises the initial value plus all
credits the partner has used, modulo the field width.

Credits of the link partner
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A TLP is transmitted only when the partner has granted the credits it needs,
one header credit and ceil(payload bytes / 16) data credits of its class,
using the modulo arithmetic of the Base Specification, section 2.6.1. A cell of
packed TLPs is sent only when the partner has granted the credits of all of
them. An UpdateFC raises the limit of its class. An UpdateFC that would leave more than
half the field range (128 header or 2048 data credits) granted and unused is a
flow-control protocol error (ERR_FC_PROTOCOL) and is ignored. An UpdateFC for a
class that was initialized as infinite is ignored.

Transaction layer
-----------------

Functions and IDs
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Function
     - Bus, device, function (ID)
     - Use of the ID
   * - Host bridge
     - 00:00.0 (0000h)
     - Requester ID of host requests, completer ID of the completions that
       the host port generates
   * - Root port p
     - 00:(p+1).0 (8 x (p+1))
     - Completer ID of the UR completions that the block generates for
       requests from or toward port p

Root port p sits at device p + 1 because the enumeration of cocotbext-pcie's
root complex model skips device 0 of bus 0, where it expects the host bridge.

Ingress checks
~~~~~~~~~~~~~~

Each TLP accepted by the data link layer of root port p is checked in the
order of the table, and the first check that fails decides its outcome. The
error is raised against port p with the TLP header, unless the table says
otherwise.

.. list-table::
   :header-rows: 1
   :widths: 45 40 15

   * - Check
     - Outcome
     - Error
   * - Receiver overflow: the TLP needs more credits of its class than the port
       has allocated and the partner has not yet used
     - Discarded. Its credits are not consumed
     - ERR_RCV_OVERFLOW
   * - Malformed: undefined Fmt and Type, a TLP prefix (Fmt 100b), payload size
       different from 4 x Length bytes (Length 0 meaning 1024 DW), a digest
       missing or extra against TD, payload above the port's MPS, a memory
       request crossing a 4 KB boundary, TC other than 0, a memory write or
       completion with a digest (TD set) whose payload is above the MPS of the
       root port it is routed to
     - Discarded. A malformed non-posted request gets no completion
     - ERR_MALFORMED
   * - Unsupported request: I/O request, locked memory read, AtomicOp,
       configuration request (Type 0 or Type 1), memory request while Bus
       Master Enable of port p is clear, memory request that Routing sends to
       port p itself, unsupported message (see `Messages and INTx`_)
     - Non-posted: UR completion back to the requester through port p.
       Posted: discarded
     - ERR_UNSUPPORTED
   * - Poisoned (EP set)
     - Toward a peer port: forwarded unchanged. Toward the host: a write is
       discarded, a non-posted request gets a UR completion, and a completion
       ends its host request in error
     - ERR_POISONED
   * - Completion with no destination (see `Routing`_)
     - Discarded
     - ERR_UNEXPECTED_CPL

A UR completion generated for a rejected request carries status UR, the
completer ID of root port p, the request's requester ID, tag, TC and RO, and
IDO set only when the request had IDO set and IDO Completion Enable of port p
is set. For a memory read its Byte Count is the request's byte count and its
Lower Address is address bits 6:0 of the first enabled byte. For any other
request Byte Count is 4 and Lower Address is 0. The UR completions that
the block generates for peer requests follow the same rules, and for a memory
read that has already received part of its data, Byte Count and Lower Address
describe the part not yet completed.

A TLP digest is carried through unchanged and is not checked.

Routing
~~~~~~~

Root port j claims a memory address A when its Memory Space Enable (Command
bit 1) is set and A lies in its memory window or its prefetchable window. The
memory window covers Memory Base bits 15:4 (as address bits 31:20) to Memory
Limit bits 15:4 (as address bits 31:20) with address bits 19:0 all ones, for
addresses below 4 GB. The prefetchable window is formed the same way from the
prefetchable base and limit registers and their upper 32-bit extensions. A
window whose base is above its limit is empty. Root port j claims bus number B
when Secondary Bus Number <= B <= Subordinate Bus Number and the Secondary Bus
Number is not 0. Where claims overlap, the lowest-numbered port wins.

A memory request or address-routed message from root port p goes to the port
that claims its address, provided that port is not p. A memory request or
address-routed message that port p itself claims is an unsupported request. A request that no port claims goes to
the host.

A completion from root port p goes by the bus of its requester ID to the port
that claims that bus, provided that port is not p. A completion whose requester
ID is 0000h goes to the host. Any other completion has no destination and is
an unexpected completion. A host completion must also match an outstanding
host request (`Completion matching and timeout`_), or it is an unexpected
completion. A peer completion is forwarded by its bus alone, and whether it
matches an entry of the forwarded-request table of port p (`Forwarded peer
requests`_) decides only whether an entry is freed, so the requester judges a
peer completion that it no longer expects, as behind any switch.

An ID-routed message goes by the bus of its destination ID to the port that
claims that bus, if that port is not p, and is otherwise terminated at port p.

Requests from the host are routed the same way by the AXI address map (see
`AXI subordinate`_). A routing decision uses the configuration values in
force when the TLP's header is decoded, and is not revisited.

Messages and INTx
~~~~~~~~~~~~~~~~~

Messages to the root complex (routing 000b), local messages (100b), gathered
messages (101b) and the reserved routings 110b and 111b terminate at the
receiving root port, as do ID-routed messages that find no peer destination
and address-routed messages that no port claims. A broadcast message (011b) from below is an unsupported
request. Terminated messages are handled by message code.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Message code
     - Handling
   * - 20h to 23h, Assert_INTA to Assert_INTD
     - Sets the port's virtual wire for INTA to INTD
   * - 24h to 27h, Deassert_INTA to Deassert_INTD
     - Clears the virtual wire
   * - 30h ERR_COR, 31h ERR_NONFATAL, 32h and 33h ERR_FATAL
     - ERR_MSG_COR, ERR_MSG_NONFATAL or ERR_MSG_FATAL against the port, without
       a header
   * - 18h PM_PME, 1Ah and 1Bh PME_TO_Ack, 7Fh Vendor_Defined Type 1
     - Dropped and counted in MSG_DROPPED of the port, with no error
   * - Any other code
     - Dropped, ERR_UNSUPPORTED with the header

PME_TO_Ack is 1Bh in the Base Specification and 1Ah in cocotbext-pcie's
``MsgType``, so both codes are dropped quietly. ERR_FATAL is 33h in the Base
Specification and 32h in ``MsgType``, so both codes raise ERR_MSG_FATAL. ``intx[k]`` is the OR over the
eight root ports of the virtual wire for INTA + k. A root port's four wires
are cleared when the port enters DL_Inactive. Forwarded INTx messages are not
swizzled, because each device below a root port is device 0 of its bus.

Splitting
~~~~~~~~~

A memory write or a completion with data whose payload is larger than the MPS
of its egress root port is split as it is written into the input store. Each
piece is a TLP of its own, with the original's header format, attributes,
traffic class, poisoned bit, requester ID and tag, and with Length and the
fields below rewritten. The pieces cross the switch and leave the egress in
address order, and each reserves the credits of the link partner that it needs
as a TLP (one header credit and its own data credits). A partner that
advertises credits for one TLP of the MPS (PH 1 and PD 8 at MPS 128) therefore
receives a 512-byte write as four or five pieces. The MPS that decides the
split is the one the egress port has when the TLP's first beat reaches the
store. TLPs toward the host port are never split.

A memory write is cut at every address that is a multiple of the egress MPS.
The first piece keeps the original First DW BE, the last piece the original
Last DW BE, and all other byte enables are Fh. A piece of one DW carries its
byte enables in First DW BE with Last DW BE 0. Each piece carries the address
of its first DW.

A completion knows its start only modulo 128, from its Lower Address. Let D be
the Lower Address rounded down to a DW. The first piece ends at the largest
multiple of the egress port's RCB (Link Control bit 3) that is not above
D + MPS, and every later piece is one MPS long except the last. Each piece
carries the Byte Count remaining from its first byte, and each piece after the
first has the Lower Address of its first byte, which is a multiple of the RCB.
The first piece keeps the original Lower Address. For example, a completion of
512 bytes with Lower Address 66h and Byte Count 2000 toward a port at MPS 128
and RCB 64 becomes pieces of 92, 128, 128, 128 and 36 bytes with Lower
Addresses 66h, 40h, 40h, 40h and 40h and Byte Counts 2000, 1910, 1782, 1654 and
1526.

A TLP with a digest is never split, because the ECRC would not hold for its
pieces. The ingress treats one that its egress would have to split as
malformed (see `Ingress checks`_).

The pieces of a TLP return exactly the credits that the TLP consumed at the
ingress, not the credits of the pieces as TLPs, when the last piece leaves the
store or is discarded (see `Credits advertised by a root port`_).

Software must quiesce a root port before it lowers the port's MPS, because a
TLP already in the block keeps the size it was given when it was written. The
egress checks every TLP against the port's current MPS. A memory write,
completion or other TLP with data whose payload is above it is not sent. It
is dropped whole, the credits that it had consumed are given back to the
ledger of the link partner, and it is counted at the egress port in
DISCARD_POSTED, DISCARD_NONPOSTED or DISCARD_COMPLETION by its class. No error
is raised and the port is not contained, because only software that lowered
the MPS without quiescing the port can cause the drop.

Ordering
~~~~~~~~

For each pair of ingress and egress ports, TLPs leave as follows. The host
port is ingress 8 for CPU requests and the DMA read completions it forms, and
egress 8 for what leaves through the AXI manager.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Later TLP and earlier TLP of the same pair
     - Rule
   * - Posted after posted
     - Never passes
   * - Non-posted after non-posted, completion after completion
     - Never passes
   * - Non-posted after posted
     - Passes only with IDO set and a requester ID that differs from those of
       all earlier posted TLPs still in the block. The block may hold it anyway
   * - Completion after posted
     - Passes only when RO is set, when it completes an I/O or configuration
       write, or when IDO is set and its completer ID differs from the
       requester IDs of all earlier posted TLPs still in the block. The block
       may hold it anyway
   * - Posted after non-posted or completion
     - May pass, and is never held behind a non-posted request or completion
       that lacks credits
   * - Non-posted and completion, either order
     - May pass

Completions of one request share a queue, so they leave in address order.
Several small TLPs can share one 64-byte cell. A cell uses an ordering
relaxation only when every TLP in it qualifies for one. Otherwise the cell
waits until all earlier posted TLPs of its pair have left, so a strictly
ordered completion packed behind a relaxed one never passes a posted write.
There is no ordering between TLPs of different ingress ports.

At the host port the AXI manager keeps these rules as follows. Posted writes
from ingress port i all use AWID i and are issued in order. A read from port i,
or a completion from port i for a CPU request, is issued (AR) or returned (R)
only after all earlier posted writes from port i have received their B
responses, unless the relaxations above allow it to pass. Posted writes never wait for
reads, read data or completions at the host port, so a stalled AXI read
channel or a CPU that holds ``s_axi_rready`` low does not stop DMA writes and
MSIs. A peer non-posted request that waits for a free entry in the target
port's table of forwarded requests lacks credits in this sense, so posted
writes toward that port pass it.

Forwarded peer requests
~~~~~~~~~~~~~~~~~~~~~~~

Each root port keeps a table of 32 entries for the non-posted requests that
peer root ports have sent toward it. An entry is made when the request's cell
reaches the port's output across the crossbar, whether or not the port is
blocked, and holds the UR completion that would answer the request (requester
ID, tag, byte count and lower address) with the requesting port and the tick
at which it was made. Host requests are not entered, because the completion
tracker answers them.

The entries are a credit class of the port's output. A grant reserves one
entry for every request from a root-port input that starts in its cells,
together with the header credits, and the reservation is returned when the
request's cell has been reassembled. The non-posted header credit that the
port's output offers to root-port inputs is the smaller of the partner's
credit and the entries that are neither used nor reserved. The host input sees
the partner's credit alone. A peer non-posted request that finds no entry
waits at its input like one that lacks credits, so posted writes toward the
port pass it and it counts toward its claim and credit stall. A cell holds at
most four requests, so the packing rule never needs more entries than the
table has.

An entry is freed when the final completion for its requester ID and tag
leaves the port's input. A completion is final when its status is not SC, when
it carries no data, or when its payload reaches the byte count it carries. It
leaves when its last cell has crossed the crossbar. It also leaves when the
input discards it because its destination port is blocked, either on arrival
or in the flush of the input's queues toward that port (see `Errors and
containment <errors.rst>`_), where part of its cells may already have
crossed. A completion that the input drops on arrival for lack of room leaves
in the same way. A completion that containment of the port itself discards
inside the input, or cuts off after some of its cells have crossed, leaves
its request to be answered, and so does one with a beat that carries an
uncorrectable error. A completion that
matches no entry, or an entry whose final completion is already crossing,
changes nothing.

A successful completion that is not final updates the entry of its request
once its last cell has crossed without an uncorrectable error. The entry then
holds the Byte Count and Lower Address of the bytes still expected, as the
completion rules of the Base Specification give them for the next completion.
For example, a read of 400 bytes at offset 17h that has received 233 bytes is
answered with Byte Count 167 and Lower Address 00h.

An entry older than PEER_AGE_LIMIT ticks of the completion tracker's time base
is freed without a completion within 32 cycles of reaching the limit, unless
its final completion is crossing. It is counted in PEER_AGED and logged in
PEER_AGED_LAST. The limit must be set above
the requesters' completion timeout, so that a requester has given up on the
request before its entry goes. A limit of 0 turns ageing off. Ageing stops
while the table is answered.

When the port is contained or reset, each entry still in the table is
answered with a UR completion from the port to its requester in step 4 of
`Errors and containment <errors.rst>`_, and the table is emptied. Each answer
is counted once in DISCARD_NONPOSTED of the port. The requester sees exactly
one of its final completion and the UR answer.

An entry whose requesting root port has been reset or contained since its
request left that port is orphaned (see the port reset rules of `Errors and
containment <errors.rst>`_). Step 4 frees it without a UR completion and counts
it in DISCARD_NONPOSTED like an answer. A final completion from the port's
device still frees it and is routed to the requesting port like any
completion, and ageing frees it as any other entry.

Credit stall
~~~~~~~~~~~~

A TLP at the head of its queue that has waited STALL_LIMIT timeslots (four
cycles each) for credits of root port j raises ERR_CREDIT_STALL against port j.
With its containment enabled this contains port j and flushes the TLPs queued
toward it, so a partner that stops returning credits cannot hold the AXI
subordinate. STALL_LIMIT is a block register that applies to each root port
separately, and 0 disables the check. The claim that a head raises after
CLAIM_WAIT timeslots does not restart its stall count.

Two-cell grants
~~~~~~~~~~~~~~~

The crossbar has two 128-bit lanes per port, so one grant can move two cells
of one VOQ in its timeslot. The second cell is the next cell of the same TLP,
whose credits were reserved with the TLP's first cell, so it needs no credit
test. When the head TLP has one cell left, the second cell may instead be the
first cell of the queue entry behind it in the same sub-queue, which carries
that entry's own credit need and is offered only under the conditions of the
chapter Cell switching: VOQ store and ordering engine (Two-cell grants). The
grant moves a second cell only when the output's reassembly pool has room for
both cells. Otherwise the grant moves one cell and the second waits for the
next grant. Both cells arrive at the output in the same timeslot and the TLP
is released when its last cell has arrived, exactly as with one cell per
grant. Where this rule meets the other rules of this section, the outcome is
as follows.

* A continuation cell skips every credit test and every claim, whether it
  travels first or second in a grant.
* Packing is unchanged. A cell of packed TLPs is a queue entry of its own, so
  it travels second in a grant only as the entry behind a head with one cell
  left, and for a one-cell entry only while at most one more entry follows
  it. A deep queue of one-cell entries therefore moves one cell per grant
  until three entries are left.
* The ordering rules are unchanged. Two cells of one TLP are in order, and an
  entry behind the head is offered only when it is eligible under the
  ordering rules.
* A grant toward a VOQ that is being flushed moves neither cell, and the
  reservations of both return when the flush ends.
* When port p is contained, a grant issued before containment began may still
  carry two cells from or to port p. Containment waits until they have
  arrived, then drops the partial TLP like any other.

A stream of TLPs that each take two cells (65 to 128 bytes) moves a whole TLP
per grant, while a deep queue of short TLPs in cells of their own moves one
cell per grant. The figures are given with the link utilization target of
`Performance`_.

AXI subordinate
---------------

Address map
~~~~~~~~~~~

An address is decoded from the start address of the burst, and the whole
burst goes to the target found there. Software must keep a burst inside one
target. The constants are in ``wk_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Range
     - Target
   * - ``ECAM_BASE`` (E000_0000h), ``ECAM_SIZE`` (256 MB)
     - Configuration space. Bus 0 is served by the block, other buses become
       configuration requests
   * - ``REG_BASE`` (DFFF_0000h), ``REG_SIZE`` (64 KB)
     - Block registers
   * - An address claimed by root port j (see `Routing`_)
     - Memory requests to port j
   * - Any other address
     - DECERR, with no request made

Within the ECAM window, address bits 27:20 are the bus, bits 19:15 the device,
bits 14:12 the function and bits 11:2 the register. A configuration access
(ECAM) or register access must be a single beat of at most 4 bytes inside one
DW. Any other burst to these windows gets SLVERR on each beat (read data all
ones) and has no effect. The byte enables of the access are the bytes of that
DW selected by ``s_axi_wstrb`` for a write or by the address and size for a
read.

Configuration accesses are routed by bus B:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Bus
     - Action
   * - 0
     - Served by the block: device 0 is the host bridge and devices 1 to 8
       are root ports 0 to 7, all function 0. Any other device or function
       reads all ones and ignores writes
   * - The secondary bus of the port that claims B
     - Type 0 configuration request to that port for device 0. Devices 1 to
       31 are answered by the block as UR without a request
   * - Above the secondary bus of the port that claims B
     - Type 1 configuration request to that port
   * - Not claimed
     - Answered by the block as UR without a request

Memory writes
~~~~~~~~~~~~~

A write burst to a root port window becomes memory write requests toward that
port. Take the bytes of the burst in the order their beats arrive, each with
its address from the burst type, keeping only the bytes whose strobes are set
and that lie in the beat's active lanes. A run is a maximal sequence of these
bytes with consecutive addresses. Each run is cut at each address that is a
multiple of 512, and each piece becomes one memory write. A run never
continues from one beat of a FIXED burst into the next, even where the next
beat's bytes follow on. So a write is broken wherever the strobes are not
contiguous, a FIXED burst gives one write or more per beat, and a WRAP burst
is broken where it wraps. A burst with no strobe set
produces no request. The writes use requester ID 0000h, tag 0, TC 0, RO 0,
IDO equal to IDO Request Enable of the port, and the 32-bit header format for
addresses below 4 GB.

The B response of a memory write burst is OKAY and is returned once all
writes of the burst have entered the host input store. This is also true when
the port is blocked, in which case the writes are discarded and counted. B
responses of one AWID return in AW order. Bursts are taken in AW order and W
data is taken in AW order, so the writes of successive bursts reach the host
input in AW order whatever their IDs.

Memory reads
~~~~~~~~~~~~

An INCR read burst to a root port window becomes one memory read request
covering the bytes from ``s_axi_araddr`` to the last byte of the burst, up to
4096 bytes, with First and Last DW BE marking the exact bytes. A FIXED burst
becomes one request per beat, each for the bytes of that beat. A WRAP burst
becomes one request for its whole wrap container (the burst size times the beat
count, aligned to that size), and its beats are returned in wrap order. Read
requests use the same header fields as writes and each takes a tag.

R data of a successful read places each byte in the lane of its address, and
bytes of a beat outside the transfer read as zero. A read that fails
(completion status other than SC, poisoned data, timeout, or a blocked or
contained port) returns SLVERR with all-ones data on each beat that was not
already returned with good data. Beats returned before the failure keep their
OKAY response.

Configuration requests
~~~~~~~~~~~~~~~~~~~~~~

A configuration request to a secondary bus takes a tag and uses requester ID
0000h. A configuration read that succeeds returns the completion's DW in each of the
four DW lanes of the beat. A configuration
read that fails for any reason (UR, CA, CRS, poisoned completion, timeout,
blocked port, unclaimed bus) returns OKAY with all-ones data, so enumeration
sees an absent function. A configuration write is non-posted, and its B
response is returned after its completion: OKAY for status SC and SLVERR
otherwise, including timeout and a blocked port. Accesses to bus 0 and
unclaimed buses are answered without a request, always OKAY.

Register accesses
~~~~~~~~~~~~~~~~~

Register accesses are served by the block and answered OKAY. Offsets that hold
no register read zero and ignore writes.

Tags, IDs and the read buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each memory read request and each configuration request to a secondary bus
takes one of 64 tags, and memory writes take none. The tag field of the request
is 8 bits. Bits 5:0 are the tag index and bits 7:6 a generation, which advances
by one whenever the index is ended by a timeout or by containment. The AR or AW
handshake of a burst that needs a tag happens only when a tag is free, and the
burst's first request takes it in that cycle. The further requests of a FIXED
burst take tags one at a time as tags become free.

R beats of one ARID return in AR order, and beats of different ARIDs may
interleave beat by beat. The oldest outstanding read of each ARID returns its
data as completions arrive. A read that is accepted while an older read of the
same ARID is outstanding reserves (ARLEN + 1) x 16 bytes, rounded up to a
multiple of 32, in a 16 KB read buffer, and its AR handshake waits until that
room is free. Room is given back in the order it was reserved, once the read
that holds it and every read that reserved room before it have finished. At
most 64 reservations are held at once, counting those of finished reads whose
room has not yet been given back. A burst that needs a reservation while 64
are held waits at its AR handshake as it does for room, and the later beats of
a FIXED burst, which reserve one each, can also wait for theirs after the
handshake. Because AR is taken in order, this wait also holds later reads
of other IDs. Sixty-four 4096-byte reads with different IDs can be outstanding
at once.

Completion matching and timeout
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A completion for a host request must come from the root port the request was
sent to, carry requester ID 0000h and the tag and generation of an outstanding
request, and carry the byte count and lower address that the request expects
next. Otherwise it is an unexpected completion and is discarded. A matching
completion that does not end the request leaves the tag in use.

The completion timeout is T = (CPL_PRESCALE + 1) x CPL_TIMEOUT cycles, where a
CPL_TIMEOUT of 0 counts as 1. A request that has received no final completion
T cycles after it took its tag ends as a timeout (ERR_CPL_TIMEOUT against its
port). Its AXI response is never issued before T cycles and is issued no
later than T + CPL_PRESCALE + 97 cycles after the tag was taken, a margin that
is called one sweep. The bound holds while R or B is ready and no older
transaction of the same ID is still returning its response. A change of
CPL_PRESCALE changes the tick length for requests already outstanding. A change
of CPL_TIMEOUT applies to requests that take their tag after the write.

A request whose tag is ended by a timeout or by containment before the
request has left the host input is never carried out, so a configuration write
discarded in the host input never reaches its device. A request that had
already left the host input when it timed out may still be carried out by its
completer, although the CPU was given an error. The decision is taken
when the request's cell crosses the crossbar, in the same pipeline stage as
the tag's end. A request that crosses in the cycle its tag ends is not carried
out, and one that crosses a cycle earlier is carried out and then ends as an
ordinary timeout. A request that is not carried out is dropped at its root
port's output without any effect on the link, its credits and buffer space are
returned, and it is counted once in HOST_DISCARDS. A request whose tag ends
before it has entered the host input is dropped in the host bridge and is
counted once in HOST_DISCARDS as well. A completion that arrives
after its request timed out carries a stale generation and is an unexpected
completion.

Response summary
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Request
     - Success
     - Failure
   * - Memory write
     - OKAY when all writes have entered the host input
     - DECERR for an unmapped address. Otherwise OKAY
   * - Memory read
     - OKAY with data
     - SLVERR with all-ones data
   * - Configuration read
     - OKAY with data
     - OKAY with all-ones data
   * - Configuration write
     - OKAY after an SC completion
     - SLVERR after any other outcome on a secondary bus
   * - Register access, bus 0 configuration access
     - OKAY
     - SLVERR for a burst that is not a single beat inside one DW

AXI manager
-----------

The AXI manager carries the TLPs that leave through port 8: DMA writes and
reads from root ports, MSI writes from devices, and the MSIs that the block
sends on containment. Each burst is INCR with 16-byte beats, starts at the
first byte of its request rounded down to 16 bytes and ends at the beat that
holds its last byte.

A memory write becomes one AW burst with WSTRB set for the enabled bytes
only. A write with no enabled byte (a zero-length write) is issued as one beat
with WSTRB zero. AWID is the number of the ingress port, 0 to 7 for root ports
and 8 for the MSIs of the block. A B response other than OKAY is counted in
HOST_WRITE_ERRORS and otherwise ignored, because the write was posted.

A memory read becomes one AR burst with ARID 16 + i for a read from root port
i. A read cannot cross a 4 KB boundary (that would be malformed), so it never
needs more than 256 beats and is not split. Reads of all root ports are
outstanding together, up to 32 reads and 16 KB of read data in all, and a
read never waits for the reads of another port. The data returns as
completions
with completer ID 0000h, the request's requester ID, tag, TC and RO, and IDO
set when the request had IDO set and IDO Completion Enable of the requester's
port is set. A read whose data fits within the MPS of the requester's port,
counted from its first DW, is answered with one completion. A longer read is
answered with completions cut as `Splitting`_ cuts a completion larger than
the MPS. A zero-length read (one DW with no byte enabled) reads one beat
and is answered with one DW of that data and Byte Count 1.

The manager keeps and frees these orders:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Order
     - Rule
   * - R responses of different ARIDs
     - Free. The subordinate may return reads of different root ports in any
       order and interleave their beats. RREADY is never low after
       initialization
   * - Completions of one read
     - Kept. They leave in address order
   * - Completions of different reads of one root port
     - Kept. They leave in request order
   * - Completions of reads of different root ports
     - Free. They interleave by whole TLPs
   * - Reads of one root port on AR
     - Kept. They are issued in request order
   * - Reads of different root ports on AR
     - Free. A read that waits for the B responses of its own port is passed
       by later reads of other ports, unless more than 10 reads wait in the
       bridge in all
   * - Posted writes of one root port
     - Kept. They are issued in order on one AWID
   * - A read, or a completion of a CPU request, behind earlier posted writes
       of its root port
     - Kept, except as `Ordering`_ relaxes it. The read is issued on AR only
       after those writes have their B responses

The read data is staged in a 16 KB buffer whose space a read reserves when it
issues on AR. Input 8 takes one cell per timeslot, and a 128-byte completion
at MPS 128 takes three cells, so inbound read data can enter input 8 at up to
about 4.1 GB/s (4.9 and 5.5 GB/s at MPS 256 and 512). The buffer holds about
1,500 cycles (4 us) of data at 4.1 GB/s. A read holds its space from AR until
its last completion has been read out, so input 8 stays busy with inbound
read data while the host memory latency from AR to the first R beat, plus the
time a read spends in the buffer, stays below that. With 4 KB reads the time
in the buffer is about 400 cycles, which leaves about 1,100 cycles (2.9 us) of
host memory latency. A slower memory reduces inbound read data in
proportion. Short reads are limited by the 32 read slots instead. This sizing
is derived, not measured in the block.

If root port p is contained or reset while its reads or writes are outstanding
on the manager, their responses are stale. R beats and B responses of stale
transactions are consumed without effect and counted in HOST_STALE, and never
produce a completion. A read still queued in the bridge, and a completion
built before the closure that has not yet entered input 8, are dropped and
counted there too, however many closures they wait through. A completion
that enters input 8 while port p is still blocked is discarded there instead.
New requests of port p may be issued on the same IDs behind them.

An R beat with SLVERR ends the request with a completer abort completion (CA)
and one with DECERR ends it with an unsupported request completion (UR). That
completion carries the Byte Count still remaining. Completions already sent
stand, and the remaining beats of the burst are dropped. ERR_COMPLETER_ABORT
is raised against the requester's port for a CA completion. EXOKAY is treated
as OKAY.

An MSI sent by the block is a one-beat write of the 32-bit value
{0000h, Message Data} to the Message Address of the root port's MSI
capability, with WSTRB selecting the four bytes of that DW.

Configuration space
-------------------

Bus 0 holds the host bridge at device 0 and root port p at device p + 1, each
as function 0. Access types are listed below. Reserved bits and registers not
listed read 0 and ignore writes.

.. list-table:: Access types
   :header-rows: 1
   :widths: 15 85

   * - Type
     - Meaning
   * - RO
     - Read only, writes ignored
   * - RW
     - Read and write
   * - RW1C
     - Read, and a write of 1 clears the bit
   * - W1
     - A write of 1 starts an action, reads 0
   * - CNT
     - Counter of 32 bits that saturates at FFFF_FFFFh, and a write of any
       value clears it

Host bridge function
~~~~~~~~~~~~~~~~~~~~

The host bridge function has a Type 0 header whose registers are all RO.
Vendor ID is 1234h, Device ID 5740h, Revision ID 01h, Class Code 060000h and
Header Type 00h. All other registers of its configuration space read 0.

Root port Type 1 header
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 32 12 14 32

   * - Offset
     - Register and field
     - Type
     - Reset
     - Notes
   * - 00h
     - Vendor ID
     - RO
     - 1234h
     - 
   * - 02h
     - Device ID
     - RO
     - 5741h
     - 
   * - 04h
     - Command: bit 1 Memory Space Enable, bit 2 Bus Master Enable, bit 6
       Parity Error Response, bit 8 SERR# Enable, bit 10 Interrupt Disable
     - RW
     - 0000h
     - Bits 6, 8 and 10 have no effect. Other bits RO 0
   * - 06h
     - Status: bit 4 Capabilities List
     - RO
     - 0010h
     - Errors are reported in the vendor capability
   * - 08h
     - Revision ID
     - RO
     - 01h
     - 
   * - 09h
     - Class Code
     - RO
     - 060400h
     - 
   * - 0Ch
     - Cache Line Size
     - RW
     - 00h
     - No effect
   * - 0Eh
     - Header Type
     - RO
     - 01h
     - Single function
   * - 10h, 14h
     - Base Address Registers 0 and 1
     - RO
     - 0
     - Not implemented
   * - 18h
     - Primary Bus Number
     - RW
     - 00h
     - No effect
   * - 19h
     - Secondary Bus Number
     - RW
     - 00h
     - 
   * - 1Ah
     - Subordinate Bus Number
     - RW
     - 00h
     - 
   * - 1Ch
     - I/O Base, I/O Limit, Secondary Status
     - RO
     - 0
     - No I/O window
   * - 20h
     - Memory Base, bits 15:4
     - RW
     - 000h
     - Bits 3:0 RO 0
   * - 22h
     - Memory Limit, bits 15:4
     - RW
     - 000h
     - Bits 3:0 RO 0
   * - 24h
     - Prefetchable Memory Base, bits 15:4
     - RW
     - 000h
     - Bits 3:0 RO 1h (64-bit)
   * - 26h
     - Prefetchable Memory Limit, bits 15:4
     - RW
     - 000h
     - Bits 3:0 RO 1h (64-bit)
   * - 28h
     - Prefetchable Base Upper 32 Bits
     - RW
     - 0
     - 
   * - 2Ch
     - Prefetchable Limit Upper 32 Bits
     - RW
     - 0
     - 
   * - 30h
     - I/O Base and Limit Upper 16 Bits
     - RO
     - 0
     - 
   * - 34h
     - Capabilities Pointer
     - RO
     - 40h
     - 
   * - 38h
     - Expansion ROM Base Address
     - RO
     - 0
     - Not implemented
   * - 3Ch
     - Interrupt Line
     - RW
     - 00h
     - No effect
   * - 3Dh
     - Interrupt Pin
     - RO
     - 00h
     - The port signals by MSI only
   * - 3Eh
     - Bridge Control: bit 0 Parity Error Response Enable, bit 1 SERR#
       Enable, bit 6 Secondary Bus Reset
     - RW
     - 0000h
     - Bits 0 and 1 have no effect. Other bits RO 0

Power management capability
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 32 12 14 32

   * - Offset
     - Register and field
     - Type
     - Reset
     - Notes
   * - 40h
     - Capability ID 01h, Next Pointer 48h
     - RO
     - 4801h
     - 
   * - 42h
     - Power Management Capabilities: version 3
     - RO
     - 0003h
     - No PME, D1 or D2
   * - 44h
     - PMCSR: bits 1:0 Power State, bit 3 No_Soft_Reset
     - RW, RO
     - 0008h
     - Writes of 01b and 10b are ignored. The state does not change
       forwarding

MSI capability
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 32 12 14 32

   * - Offset
     - Register and field
     - Type
     - Reset
     - Notes
   * - 48h
     - Capability ID 05h, Next Pointer 60h
     - RO
     - 6005h
     - 
   * - 4Ah
     - Message Control: bit 0 MSI Enable, bits 3:1 Multiple Message Capable,
       bits 6:4 Multiple Message Enable, bit 7 64-bit Address Capable
     - RW (bit 0), RO
     - 0080h
     - One vector
   * - 4Ch
     - Message Address, bits 31:2
     - RW
     - 0
     - Bits 1:0 RO 0
   * - 50h
     - Message Upper Address
     - RW
     - 0
     - 
   * - 54h
     - Message Data, bits 15:0
     - RW
     - 0000h
     - Bits 31:16 RO 0

The port sends its MSI at the end of a containment sequence when MSI Enable
and Bus Master Enable are both set.

PCI Express capability
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 32 12 14 32

   * - Offset
     - Register and field
     - Type
     - Reset
     - Notes
   * - 60h
     - Capability ID 10h, Next Pointer 00h
     - RO
     - 0010h
     - 
   * - 62h
     - PCI Express Capabilities: version 2, Device/Port Type 4 (Root Port)
     - RO
     - 0042h
     - No slot
   * - 64h
     - Device Capabilities: bits 2:0 Max Payload Size Supported 010b (512),
       bit 5 Extended Tag Field Supported, bit 15 Role-Based Error Reporting
     - RO
     - 0000_8022h
     - 
   * - 68h
     - Device Control: bits 3:0 error reporting enables (correctable,
       non-fatal, fatal, UR), bit 4 Enable Relaxed Ordering, bits 7:5 Max
       Payload Size, bit 8 Extended Tag Field Enable, bit 11 Enable No Snoop,
       bits 14:12 Max Read Request Size
     - RW, bit 8 RO
     - 2910h
     - MPS values above 010b are stored as 010b. Bits 4, 11 and 14:12 have no
       effect. Bit 8 reads 1 because host requests always use 8-bit tags
   * - 6Ah
     - Device Status: bit 0 Correctable, bit 1 Non-Fatal, bit 2 Fatal, bit 3
       Unsupported Request Detected
     - RW1C
     - 0000h
     - Set by each detected error of that kind, masked or not
   * - 6Ch
     - Link Capabilities: bits 3:0 Max Link Speed 3 (8 GT/s), bits 9:4 Max
       Link Width 4, bit 19 Surprise Down Error Reporting Capable, bit 20 Data
       Link Layer Link Active Reporting Capable, bits 31:24 Port Number p
     - RO
     - p x 0100_0000h + 0018_0043h
     - No ASPM
   * - 70h
     - Link Control: bit 3 Read Completion Boundary (0: 64, 1: 128 bytes),
       bit 4 Link Disable, bit 5 Retrain Link, bit 6 Common Clock
       Configuration, bit 7 Extended Synch
     - RW, bit 5 W1
     - 0000h
     - Bits 6 and 7 have no effect
   * - 72h
     - Link Status: bits 3:0 Current Link Speed, bits 9:4 Negotiated Link
       Width, bit 11 Link Training, bit 13 Data Link Layer Link Active
     - RO
     - 0801h
     - Speed 1, 2 or 3 and width 1, 2 or 4 from ``link_rate`` and
       ``link_width`` while ``link_up`` is high. Speed 1 and width 0 while it
       is low. Link Training is 1 while ``link_up`` is low and the port is
       neither contained nor has Link Disable or Secondary Bus Reset set
   * - 74h to 7Bh
     - Slot Capabilities, Control and Status
     - RO
     - 0
     - 
   * - 7Ch
     - Root Control: bit 0 System Error on Correctable Error Enable, bit 1 on
       Non-Fatal, bit 2 on Fatal, bit 3 PME Interrupt Enable
     - RW
     - 0000h
     - Bit 3 has no effect
   * - 7Eh
     - Root Capabilities
     - RO
     - 0000h
     - No CRS Software Visibility
   * - 80h
     - Root Status
     - RO
     - 0
     - PME messages are dropped
   * - 84h
     - Device Capabilities 2
     - RO
     - 0
     - Timeouts are set in the block registers
   * - 88h
     - Device Control 2: bit 8 IDO Request Enable, bit 9 IDO Completion Enable
     - RW
     - 0000h
     - 
   * - 8Ch
     - Link Capabilities 2: bits 7:1 Supported Link Speeds Vector 0000111b
     - RO
     - 0000_000Eh
     - 
   * - 90h
     - Link Control 2: bits 3:0 Target Link Speed
     - RW
     - 0003h
     - No effect on the model
   * - 92h to 9Bh
     - Link Status 2, Slot Capabilities 2, Slot Control 2 and Status 2
     - RO
     - 0
     - 

IDO Request Enable sets IDO on the memory requests that the host sends
through the port. IDO Completion Enable allows IDO on the completions that the
block generates toward the port. Forwarded TLPs keep their attributes.

Vendor-specific extended capability
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The error and containment registers of a root port sit in a vendor-specific
extended capability at 100h, the only extended capability. Configuration
offsets from 58h to 5Fh, from 9Ch to FFh and from 14Ch to FFFh read 0. The bit
layout of the error registers is that of ``wk_err_e`` and is given in
`Errors and containment <errors.rst>`_.

.. list-table::
   :header-rows: 1
   :widths: 10 22 10 14 44

   * - Offset
     - Register
     - Type
     - Reset
     - Fields
   * - 100h
     - VSEC_HEADER
     - RO
     - 0001_000Bh
     - Capability ID 000Bh, version 1, next 000h
   * - 104h
     - VSEC_ID
     - RO
     - 04C1_0001h
     - VSEC ID 0001h, revision 1, length 04Ch bytes
   * - 108h
     - ERR_STATUS
     - RW1C
     - 0
     - One bit per error class
   * - 10Ch
     - ERR_MASK
     - RW
     - 0
     - A set bit masks the class
   * - 110h
     - ERR_SEVERITY
     - RW
     - 002D_8B00h
     - 1 for fatal. Bits of correctable classes RO 0
   * - 114h
     - CONTAIN_ENABLE
     - RW
     - 002D_8900h
     - 1 to contain the port on the class. Bits of correctable classes RO 0
   * - 118h
     - CONTAIN_CONTROL
     - W1
     - 0
     - Bit 0 TRIGGER: contain the port now
   * - 11Ch
     - CONTAIN_STATUS
     - RW1C, RO
     - 0
     - Bit 0 CONTAINED (RW1C, the write releases the port), bit 1
       SEQUENCE_ACTIVE, bits 6:4 STEP (``wk_contain_step_e``), bits 12:8
       REASON (error class, 1Fh for TRIGGER), bit 16 LINK_DISABLED, bits
       23:20 FORCED (RO, a containment stage of the last sequence reached its
       bound: bit 20 FLUSH, 21 REASM, 22 TAGS, 23 ANSWER), bit 24 INCOMPLETE
       (RO, a stage of the last sequence ended before its units were done)
   * - 120h
     - HDR_LOG_STATUS
     - RO, RW1C
     - 0
     - Bits 4:0 FIRST_ERROR, bit 8 HAS_HEADER, bit 31 VALID (RW1C).
       FIRST_ERROR and HAS_HEADER keep their values until the next error is
       logged
   * - 124h to 130h
     - HDR_LOG0 to HDR_LOG3
     - RO
     - 0
     - Header DW 0 to 3, byte 4k of the TLP in bits 31:24 of HDR_LOGk
   * - 134h
     - DISCARD_POSTED
     - CNT
     - 0
     - Posted TLPs discarded
   * - 138h
     - DISCARD_NONPOSTED
     - CNT
     - 0
     - Non-posted requests discarded or answered with UR by the block
   * - 13Ch
     - DISCARD_COMPLETION
     - CNT
     - 0
     - Completions discarded
   * - 140h
     - DISCARD_REPLAY
     - CNT
     - 0
     - Unacknowledged TLPs dropped from the replay buffer
   * - 144h
     - DISCARD_UNCORRECTABLE
     - CNT
     - 0
     - TLPs discarded or nullified for an uncorrectable memory error
   * - 148h
     - MSG_DROPPED
     - CNT
     - 0
     - Messages dropped quietly

Enumeration
~~~~~~~~~~~

The configuration space supports the enumeration of cocotbext-pcie's root
complex model (``RootComplex.enumerate``) carried out through the ECAM window.
That model skips device 0 of bus 0 and reads the Vendor and Device IDs of
devices 1 to 31, where it finds the eight root ports at devices 1 to 8 and all
ones elsewhere. For each root port it reads Header Type 01h, writes all ones
to both BARs and FFFF_F800h to the Expansion ROM register and reads back 0 from
each, walks the
capability list from 34h (PM at 40h, MSI at 48h, PCI Express at 60h), reads
Device Capabilities and writes Device Control with the MPS it chose, and may
set Bus Master Enable and program the MSI capability. It then writes Primary,
Secondary and Subordinate Bus Number with a three-byte write at 18h,
enumerates the secondary bus through Type 0 requests, writes the bus numbers
again and programs the I/O registers (which ignore the writes) and the memory
and prefetchable windows. Each of these accesses lies within one DW and is
answered as this section specifies.

Block registers
---------------

The block registers sit in the register window at ``REG_BASE`` + offset. They
are 32 bits wide. Counters (CNT) follow the access type table above.

.. list-table::
   :header-rows: 1
   :widths: 10 22 10 14 44

   * - Offset
     - Register
     - Type
     - Reset
     - Fields and meaning
   * - 000h
     - BLK_ID
     - RO
     - 574B_0001h
     - Block identifier and version
   * - 010h
     - CPL_PRESCALE
     - RW
     - 0000_017Fh
     - Bits 15:0. One tick is CPL_PRESCALE + 1 cycles (1 us at reset)
   * - 014h
     - CPL_TIMEOUT
     - RW
     - 0000_C350h
     - Bits 23:0. Completion timeout in ticks (50 ms at reset). The range is
       1 us to over 2800 s
   * - 018h
     - CLAIM_WAIT
     - RW
     - 0000_0040h
     - Bits 15:0. Timeslots a head waits for credits before it claims the
       class
   * - 01Ch
     - STALL_LIMIT
     - RW
     - 0000_FFFFh
     - Bits 15:0. Timeslots a head waits for credits before ERR_CREDIT_STALL.
       0 disables the check
   * - 020h
     - SCRUB_CONTROL
     - RW
     - 0000_0001h
     - Bit 0 ENABLE
   * - 024h
     - SCRUB_PASSES
     - CNT
     - 0
     - Completed scrub passes over all memories
   * - 028h
     - ECC_CORRECTED
     - CNT
     - 0
     - Single-bit errors corrected, by scrub or functional read
   * - 02Ch
     - ECC_UNCORRECTABLE
     - CNT
     - 0
     - Double-bit errors found
   * - 030h
     - ECC_LAST
     - RO, RW1C
     - 0
     - Last ECC event: bits 8:0 word address, bits 15:12 memory
       (``wk_mem_e``), bits 19:16 port (0 to 8), bit 20 uncorrectable, bit 21
       found by scrub, bit 31 VALID (RW1C)
   * - 040h
     - UPSET_STATUS
     - RW1C
     - 0
     - Bits 7:0, one per TMR group (``wk_upset_e``) that disagreed
   * - 044h
     - UPSET_COUNT
     - CNT
     - 0
     - TMR disagreements
   * - 048h
     - UPSET_LAST
     - RO, RW1C
     - 0
     - Bits 2:0 group, bits 11:8 port (0 to 7 for data link and containment
       groups, 8 for the completion tracker), bit 31 VALID (RW1C)
   * - 060h
     - SCHED_TIMESLOTS
     - CNT
     - 0
     - Timeslots elapsed
   * - 064h
     - SCHED_GRANTS
     - CNT
     - 0
     - Grants issued after revalidation
   * - 068h
     - SCHED_WEIGHT_SUM
     - CNT
     - 0
     - Sum of the matched weights before revalidation
   * - 06Ch
     - SCHED_REVOKED
     - CNT
     - 0
     - Matched pairs dropped by revalidation
   * - 070h
     - SCHED_CLAIMS
     - CNT
     - 0
     - Credit claims raised
   * - 080h
     - INT_STATUS
     - RW1C
     - 0
     - Interrupt causes, see `Interrupts`_
   * - 084h
     - INT_ENABLE
     - RW
     - 0
     - Same layout as INT_STATUS
   * - 090h
     - HOST_DISCARDS
     - CNT
     - 0
     - Host requests discarded because their tag ended before they left the
       host input
   * - 094h
     - HOST_TIMEOUTS
     - CNT
     - 0
     - Host requests ended by a timeout
   * - 098h
     - HOST_WRITE_ERRORS
     - CNT
     - 0
     - AXI manager B responses other than OKAY
   * - 09Ch
     - HOST_UNCORRECTABLE
     - CNT
     - 0
     - TLPs discarded at the host port for an uncorrectable memory error
   * - 0A0h
     - PEER_AGE_LIMIT
     - RW
     - 0001_86A0h
     - Bits 23:0. Age in completion timeout ticks at which an entry of a
       forwarded-request table is freed unanswered (100 ms at reset). 0 turns
       ageing off. See `Forwarded peer requests`_
   * - 0A4h
     - PEER_AGED
     - CNT
     - 0
     - Entries freed by ageing, over all root ports
   * - 0A8h
     - PEER_AGED_LAST
     - RW1C
     - 0
     - The last entry freed by ageing: bit 31 VALID, bits 26:24 root port,
       bits 23:8 requester ID, bits 7:0 tag. When entries of several ports age
       in one cycle, the lowest port is kept. Writing 1 to VALID clears it
   * - 0B0h
     - HOST_STALE
     - CNT
     - 0
     - Stale transactions of the AXI manager after a containment or reset of
       their root port: R beats and B responses consumed without effect, reads
       dropped before AR, and completions dropped before they entered input 8

A scrub pass ends when each word of each memory has been scrubbed since the
previous pass ended.

Interrupts
----------

``irq`` is high while any bit of INT_STATUS and the same bit of INT_ENABLE are
both set.

.. list-table:: INT_STATUS and INT_ENABLE
   :header-rows: 1
   :widths: 15 25 60

   * - Bits
     - Name
     - Set when
   * - 7:0
     - PORT_ERROR
     - Root port p reports an error (see `Errors and containment <errors.rst>`_)
   * - 15:8
     - PORT_CONTAINED
     - The containment sequence of port p ends
   * - 16
     - HOST_ERROR
     - An uncorrectable memory error is found at the host port
   * - 17
     - SCRUB_UNCORRECTABLE
     - The scrubber finds a double-bit error
   * - 18
     - UPSET
     - A TMR disagreement is logged
   * - 19
     - HOST_WRITE_ERROR
     - The AXI manager receives a B response other than OKAY

``intx`` carries the INTx virtual wires of the root ports (see
`Messages and INTx`_). A root port also sends an MSI at the end of its
containment sequence.

Resets
------

Each reset below acts alone, and a reset of one root port leaves the other
ports and the host port running. While the logic behind a port is in reset, the
port accepts no transfer. For a root port in port reset or containment, that
means the receive stream is ignored and nothing is transmitted. The AXI
subordinate keeps accepting requests and answers those for the port as the
table says.

A root port is blocked while it is contained or not in DL_Active. Requests that
reach a blocked port are answered at once. A non-posted request from a peer
port gets a UR completion. A host memory read gets SLVERR with all-ones data, a
configuration read all ones and a configuration write SLVERR, each within 512
cycles of its handshake. Posted TLPs and completions are discarded. Each such
TLP is counted at the blocked port.

A TLP from root port i reaches port j when input i decides its fate, between 2
and 16 cycles after the last beat of its packet was presented on the receive
stream of port i. The state of port j in that cycle decides. A TLP decided
while port j is blocked meets the outcome above. One decided earlier is held,
and a reset or containment of port j flushes it in steps 2 and 3 of `Errors
and containment <errors.rst>`_. One decided after port j has left the blocked
state is forwarded. Port j leaves the blocked state after the last beat of the
packet that moves it to DL_Active (an InitFC2 or UpdateFC DLLP, or a TLP with a
good LCRC) has been presented, and no later than 8 cycles after that beat.
A TLP toward a port that is coming back can therefore meet either outcome, but
it is either delivered and not counted, or discarded and counted once.

A CPU memory read or configuration request reaches its port when it enters the
host input. One still in the host bridge when the port is blocked gets the
error response above and is not counted. A burst that needs a tag takes it as
its first request is loaded toward the host input, and the next such burst is
taken only after that request has entered, so only the requests of the last
burst that took a tag, and the later requests of a FIXED burst, can be in the
bridge at that moment. CPU memory writes are always counted (see `Memory
writes`_).

The port reset runs the flush path of containment (steps 2 to 4 in
`Errors and containment <errors.rst>`_) without setting the contained state.

.. list-table::
   :header-rows: 1
   :widths: 14 22 22 22 20

   * - Reset
     - Kept
     - Lost
     - Answers
     - First access after
   * - Block reset (``rst_n``)
     - Nothing
     - Everything, including configuration, registers and counters. Every
       link goes down, so the link partners lose their data link layer state
     - None. Outstanding AXI transactions get no response, and the packet in
       transmission on each link is abandoned
     - After INIT_CYCLES, AXI requests are served with reset values. Root
       port windows are closed, so memory accesses get DECERR. Every
       ``link_disable`` stays high until LINK_RESET_CYCLES after reset, and
       each root port is blocked until its link has trained again and reached
       DL_Active. No surprise down error is raised
   * - Link down (``link_up`` falls)
     - Configuration space, error logs and counters of the port
     - TLPs held for or from the port, its replay buffer, sequence numbers and
       partner credits
     - Host requests to the port: error response. Peer requests to the port:
       UR completion. Forwarded-request table: UR for each entry, except
       entries of requests sent by a port that has reset or been contained
       since, which get none. Peer requests that the port sent earlier get
       no UR from the tables of other ports afterwards
     - Blocked until the link trains and reaches DL_Active. The first TLP
       then carries sequence number 0
   * - Hot reset (Secondary Bus Reset set)
     - As link down
     - As link down
     - As link down
     - Blocked until the bit is cleared and the link reaches DL_Active.
       No surprise down error is raised
   * - Containment
     - As link down, plus the error log of the first error
     - As link down
     - As link down, and the port's MSI is sent
     - Blocked until software releases the port and the link reaches
       DL_Active
   * - Release (CONTAINED written with 1)
     - Everything
     - Nothing
     - None
     - ``link_disable`` falls unless Link Disable or Secondary Bus Reset is
       set, and the port behaves as after a link down

Meetings on one resource
------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests that meet
     - Outcome
   * - Final completion and timeout of one tag in the same cycle
     - The completion wins and the request completes normally. Each host
       request gets exactly one response
   * - Completion one cycle after the timeout of its tag
     - The timeout stands and the completion is an unexpected completion
   * - Timeout and containment end of one tag
     - Whichever commits first ends the request, and the other finds no
       request
   * - Tag reuse
     - A tag is given to a new request only after the previous request's
       response was decided. Its generation advances when the previous request
       ended by timeout or containment, so a late completion never matches
   * - Two reads of one ARID
     - R returns them in AR order. The later one waits for read buffer room
       at its AR handshake
   * - Reads of different ARIDs
     - R beats may interleave. The order between them is free
   * - Writes of different AWIDs
     - Requests enter the host input in AW order. B order between IDs is free
   * - Several inputs wanting the credits of one output
     - The scheduler grants at most one input per output per timeslot and
       reserves its credits. Which input is free, except that a claim
       reserves the class for its claimant until it is served
   * - Two heads wanting one pool cell
     - A grant reserves its cell. A VOQ is not granted when its output has no
       free cell
   * - Scrub write-back and functional write to one word
     - The functional write wins. The scrub write-back is cancelled, so data
       never reverts
   * - Nak while the scrubber corrects the word being replayed
     - The replayed TLP is bit-identical to its first transmission and the
       replay restarts as for any Nak
   * - Configuration write and traffic that uses the field
     - The new value applies no later than the cycle of the write's AXI B
       response. A TLP decoded before that may use either value, and a
       decision once made is kept
   * - MPS change with TLPs queued toward the port
     - A TLP keeps the pieces it was given when it was written. One above the
       new MPS is dropped at the egress and counted as a discard of its class.
       Software must quiesce the port before lowering its MPS
   * - Error and a write to its ERR_MASK or CONTAIN_ENABLE bit in one cycle
     - The values before the write apply
   * - Status bit set by hardware and cleared by software in one cycle
     - The bit stays set
   * - Counter event and clearing write in one cycle
     - The counter reads 1 afterwards
   * - Release written while the sequence is active
     - Ignored
   * - Release and a new error of the port in one cycle
     - The release takes effect, then the error is handled and may contain
       the port again
   * - Containment of two ports at once
     - Both stop at once. Their flush steps run one port at a time, lower
       port number first
   * - Containment and link down of one port
     - The flush path runs once. The port stays contained
   * - Containment while a TLP is half across the crossbar
     - TLPs from the port are dropped at each output. TLPs toward the port
       are dropped at its output. Each is counted once
   * - TLP from a root port toward a port that leaves the blocked state
     - The state of the port in the cycle the TLP's input decides it applies
       (see `Resets`_). The TLP is either delivered and not counted, or
       discarded and counted once
   * - Host request and containment of its port
     - The request gets exactly one response, from its completion if that
       committed first and from containment otherwise
   * - Peer request from port q in the table of port p, then a reset or
       containment of q, then one of p
     - The entry is freed in step 4 of p without a UR completion and counted
       at p. An answer that leaves in the first two cycles of q's flush is
       discarded at input p and counted at q. A completion from p's device
       goes to q, and is discarded and counted at q while q is blocked
   * - DMA write and CPU read of one host memory address
     - No order. The AXI manager and subordinate are not ordered against
       each other
   * - TLPs of different ingress ports toward one egress port
     - No order

Performance
-----------

The physical layer model paces ``tx_ready`` by bytes. It gains the link rate
in bytes each cycle (10.26 bytes per cycle at Gen3 x4) and spends ``nbytes`` per
beat plus 2 bytes of framing per packet, so a TLP of L bytes occupies L + 8
bytes of link time and a DLLP 8 bytes.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Target
     - Measured as
     - Limit
   * - Idle latency
     - One 64-byte posted write between two idle Gen3 x4 root ports, from the
       cycle its last receive beat is presented to the cycle its first
       transmit beat is presented with ``tx_valid``
     - 48 cycles or fewer
   * - Link utilization
     - Under full peer-to-peer load on eight Gen3 x4 links whose partners
       advertise infinite credits, link bytes sent (packets plus framing) over
       link capacity, counted over the cycles in which the port has traffic. A
       port has traffic in a cycle when a TLP toward it has not finished on its
       link and the TLP's last receive beat was presented at least 48 cycles
       (the idle latency limit) earlier. Because the forwarded-request table
       is a credit class of the output, a cycle counts only while fewer than
       32 peer non-posted requests toward the port have left on its link
       without their final completion having left on the requester's link
     - At least 95% for each egress link
   * - Scrubbing
     - SCRUB_PASSES under full traffic with scrubbing enabled
     - Advances at least once in each window of 2^20 cycles
   * - Scheduler
     - Uniform and diagonal traffic at 0.9 load per input, 100,000 timeslots,
       in the scheduler bench
     - No input over 512 cells. Mean VOQ occupancy at most 1.5 times that of a
       maximum-weight-matching model. Matched weight at least 0.9 of the
       maximum on average
