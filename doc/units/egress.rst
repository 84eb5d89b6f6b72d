Egress
======

The egress (``mgo_egress``) buffers the equalized tones, adds one closing record per packet and drives the
receiver's AXI4-Stream output. It runs on the block reset only, so its FIFO, its record slots and its output
register keep their contents through a soft reset and an output transfer in progress is never dropped.

Tone path
---------

Tones from the equalizer enter a first-word fall-through FIFO (``mgo_fifo``) of ``EgressToneDepth`` entries,
held in a two-port SRAM (see Tone FIFO below). The equalizer issues a tone only against a credit, so the FIFO
cannot overflow and the egress never drops or repeats a tone. A tone moves from the FIFO into the output register
whenever the register is empty or its beat is taken, and ``egr_eq_credit`` pulses in the next cycle. The output
register holds ``tdata``, ``tuser`` and ``tlast`` stable while ``tvalid`` is high and ``tready`` is low.

.. list-table:: Tone beat
   :header-rows: 1
   :widths: 25 75

   * - Signal
     - Value
   * - ``tdata[15:0]``, ``tdata[31:16]``, ``tdata[47:32]``
     - I, Q (Q3.12) and reliability (UQ10.6)
   * - ``tuser``
     - Bin, first tone, last tone, header, first symbol and packet from the equalizer. End and abort flags are 0
   * - ``tlast``
     - 0

Tone FIFO
---------

The FIFO keeps its entries in a two-port RAM behind the wrapper ``mgo_sram_tp``. Port A only writes. The head of
the FIFO always sits in the read register of port B, so ``pop_data`` needs no flops of its own. The FIFO
accesses the RAM as follows:

.. list-table:: RAM accesses of the tone FIFO
   :header-rows: 1
   :widths: 40 60

   * - Cycle
     - Access
   * - Pop with two or more entries
     - Port B reads the entry behind the head, which is the head in the next cycle
   * - Push while the FIFO is empty, or holds one entry that leaves in the same cycle
     - Port B writes the tone through, so it is the head in the next cycle
   * - Any other push
     - Port A writes the tone at the write pointer

A tone is therefore visible at the head in the cycle after its push, and one push and one pop can be made in every
cycle at any fill level, exactly as with a flop FIFO. The two ports never access the same word in one cycle: a
read needs at least two entries, so the word read is never the one being written, and a full FIFO overwrites the
head's word only when the head leaves in the same cycle.

The RAM is enabled only for these accesses, so it is off while the receiver listens to noise. Note that it is
still enabled after the sequencer has returned to LISTEN while the egress drains the tones of the last packet
under backpressure. The macro listen checker therefore applies to the egress macros only once ``egr_x_busy`` and
``eq_egr_valid`` are low as well.

With ``MGO_IHP_MACROS`` defined, the wrapper places two ``RM_IHPSG13_2P_64x32_c2`` macros side by side (bits 31:0
and 63:32 of ``tone_t``) and uses rows 0 to 31. Without it, the wrapper is a behavioural array with the same read
register and write-through, which the unit tests and the formal proof use. The pointers and the count are reset,
and the array and the read register are not, because a word is always written before it is read.

.. list-table:: Size of the egress, measured with ``make synth SYNTH_TOP=mgo_rx_core``
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Value
   * - Cells, macros not counted
     - 5,927
   * - Flops
     - 1,238
   * - Macros (``RM_IHPSG13_2P_64x32_c2``, 702.83 x 74.87 um each)
     - 2
   * - Area of cells and macros
     - 214,589 um\ :sup:`2`
   * - Worst setup slack at 12.5 ns, slow corner
     - 4.42 ns

The slowest path of the unit starts at the macro output, which is valid 5.2 to 5.5 ns after the clock at the
slow corner, and runs through the packet compare and the pop to the macro's enable.

Closing records
---------------

Every packet number has one record slot. ``seq_egr_reserve`` takes the slot of its packet
(``egr_seq_slot_free`` goes low in the next cycle) and clears the packet's tone and symbol counts. The egress
counts every tone it receives for the packet, and every tone with ``last_tone`` as one symbol.
``seq_egr_close_valid`` stores the cause, the accepted header length (if the header was accepted) and the
measurements in the slot, and the window start from ``seq_egr_close_window``.

A closed record is queued when both of these hold:

* ``eq_egr_pending`` of its packet is low, evaluated from the cycle after the close, so the tones that were issued
  before an abort go out first
* every packet reserved before it has had its record queued, so records leave in the order of the reservations,
  which is packet order

A record whose packet has an accepted length and as many symbols as that length is queued with cause End,
whatever cause it was closed with. The symbol count is final by then, so this gives the end record to a packet
whose last symbol had its last tone issued before an abort closed it (interface specification, section Where
requests meet).

When a record is queued, ``egr_cfg_record_valid`` pulses with the record and its counts, and the record takes its
place in the output stream behind every tone received up to that cycle. It leaves as six beats with the packet
number in ``tuser.pkt``, the beat number in ``tuser.bin``, ``end_record`` for cause End or ``abort_record`` for any
other cause on every beat, and ``tlast`` on beat 5. The output register stays empty for one cycle after a record.
The slot is free again in the cycle after beat 5 is taken.

.. list-table:: Record beats
   :header-rows: 1
   :widths: 10 90

   * - Beat
     - ``tdata``
   * - 0
     - [31:0] tones, [47:32] symbols with their last tone
   * - 1
     - [31:0] coarse frequency word, [35:32] cause, [47:36] zero
   * - 2
     - [31:0] fine frequency word, [47:32] zero
   * - 3
     - [31:0] power, [47:32] zero
   * - 4
     - [31:0] noise, [47:32] zero
   * - 5
     - [31:0] window start, [47:32] zero

Records leave in reservation order. The record of the oldest open packet leaves as soon as it is queued and no
tone of that packet is left in the FIFO. A tone of any other packet waits at the head of the FIFO until that
record has left, because the equalizer can push a newer packet's tones a few cycles before the older packet's
close reaches the egress.

Busy and clock gate
-------------------

``egr_x_busy`` is high while the output register, the FIFO or a record beat is occupied, while a slot is closed
or queued, and while a credit or status pulse is pending. Together with the unit's own inputs in the gate enable,
this keeps the egress clock running whenever state can change.

Unit test
---------

``make test-egress`` runs ``dv/unit/egress``. Its equalizer model issues tones only against credits and pushes them
after a pipeline delay with the pending flags of the contract, and its sequencer model reserves and closes slots.
The scoreboard checks every beat against the tones pushed and the records closed. It covers these cases:

* back-to-back packets with the output always ready
* overlapping packets with the output ready 30% of the cycles
* an abort record of a newer packet closed before the older packet's end record, which waits
* an abort with tones still in the equalizer pipeline, and output stalls of 100 cycles
* packets with no tones and all four slots reserved at once, closed newest first
* a newer packet's tones pushed before the older packet is closed, which wait behind its record
* aborts with tones still in the pipeline for packets with an accepted length: every symbol issued (end record),
  the last symbol cut, no accepted length, and fewer symbols than the length
* slot free and busy timing, the status record pulses, the credits (all back at the end) and the checker
  assertions
* the egress clock behind ``mgo_clock_gate`` with the receiver's enable terms

.. list-table:: Measured with ``make test-egress``
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Value
   * - Tones checked
     - 1,990
   * - Records checked
     - 25
   * - Records that waited for an older record
     - 6

``make test-fifo`` runs ``dv/unit/fifo``, which drives the FIFO at 32 x 64, 8 x 32, 3 x 5 and 2 x 16 with random
push and pop rates from 5% to 100%, flushes and an asynchronous reset in mid-traffic. Every cycle it compares the
count, ``push_ready``, ``pop_valid`` and the head with a reference queue, and checks that the array holds a copy
of the head, which the egress proof relies on. The checker ``mgo_fifo_chk`` asserts no overflow or underflow, the
count step, fall-through and a stable head under a stall, the order of the data against its own copy of the
queue, the pointer distance, and that no word is accessed by both ports in one cycle.

.. list-table:: Measured with ``make test-fifo``
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Value
   * - Tones popped, all four FIFOs
     - 444,367
   * - Cycles with a push and a pop into a full FIFO
     - 210,172
   * - Cycles in which a push replaces the last entry as it leaves
     - 87,369
   * - Flushes and resets in mid-traffic
     - 3,023 and 6

The egress is not reset by a soft reset, so there is no soft-reset case in this test. Its interaction with a
soft reset of the equalizer is described in the equalizer document.
