Formal proofs
=============

Three units carry the invariants that simulation misses most easily: the FFT owns its buffers exclusively, the
sequencer closes every packet once and returns to listen within a bound, and the egress lets nothing be lost,
duplicated or reordered between the equalizer and the output stream. ``make formal`` proves them with
SymbiYosys at 128 points. Each unit is read by Yosys (``read_slang`` with ``FORMAL`` defined) inside a small
formal top in ``syn/formal/`` that constrains the unit's inputs to the behaviour of its neighbours with ``assume``.
The properties are immediate assertions in the checker modules. The same properties are written as concurrent SVA
in the ``else`` branch of each checker, for Verilator.

Running the proofs
------------------

``make formal`` runs every proof in parallel in ``build/formal/<unit>_<task>/`` and writes each log to
``build/formal/<unit>_<task>.log``. It prints one ``PASS formal <unit> <task>`` or ``FAIL formal <unit> <task>``
line per proof and exits nonzero if any proof fails, is undecided, times out (900 s in SymbiYosys, 1800 s around
it) or cannot run. Every script counts the assertions in the model before the proof starts, so a checker that
drops out of the model fails the run instead of proving nothing.

.. list-table:: Proofs run by ``make formal``
   :header-rows: 1
   :widths: 14 22 16 48

   * - Unit
     - Script and task
     - Engine
     - Result
   * - FFT
     - ``mgo_fft.sby prove``
     - abc pdr
     - Proved for all depths, 21 assertions, 1.5 to 5 minutes
   * - Sequencer
     - ``mgo_seq.sby prove``
     - abc pdr
     - Proved for all depths, 6 assertions, 0.5 to 2 minutes
   * - Egress
     - ``mgo_egress.sby bmc``
     - smtbmc boolector
     - Bounded to 12 cycles from reset, 5 assertions, full configuration, 0.5 to 2 minutes
   * - Egress
     - ``mgo_egress.sby bmc_small``
     - smtbmc boolector
     - Bounded to 12 cycles from reset, 5 assertions, 4-entry tone FIFO and 4-bit tone counters, 0.5 to 2
       minutes

The ``bmc`` task of the FFT and sequencer scripts runs a short bounded check (24 cycles) that gives a readable
trace when an assertion fails. ``make formal`` does not run it. The times are wall-clock times of ``make formal``
with all four proofs in parallel, and they depend on the load of the machine.

Common setup
------------

Every formal top holds ``rst_n`` low in the first cycle and high afterwards, and the assertions are sampled while
``rst_n`` is high. Resets in mid-operation are left to simulation. Registers without a reset start from any value.

Two wrappers are replaced by formal models in ``syn/formal/``:

* ``mgo_sram_sp`` returns a free value on ``rdata`` in every cycle, so the buffer contents are unconstrained and
  only the control is proved. The FFT data path above the banks stays in the model.
* ``mgo_clock_gate`` passes the clock through. The sequencer proof asserts that every flop behind the slot clock
  gate holds its value whenever the gate enable is low, so the open gate stores exactly what the gated clock would.

FFT
---

The formal top ``mgo_fft_formal`` instantiates ``mgo_fft`` with ``cfg_fft.size`` fixed to ``Fft128`` and every
other input free, including the sample index, window start, limit, abort and pilot adjust. Two assumptions model
the neighbours:

* the back end asserts ``be_fft_sym_ready`` only with ``fft_be_sym_valid``, and reads only the presented buffer
* a new packet's ``seq_fft_circ_start`` never comes while the previous packet's LTS1 buffer waits for its delay
  reads (fine timing issues all N reads during LTS2, and the sequencer aborts a packet before it starts a new one)

.. list-table:: FFT properties
   :header-rows: 1
   :widths: 36 64

   * - Checker
     - Asserted in every cycle
   * - ``mgo_fft_chk``
     - A bank is written only when its buffer's owner is the capture or the transform, and never while a reader
       (delay read or readout) owns it. A bank is enabled only for an owned buffer. At most one buffer is in
       transform and at most one in readout. The engine accesses only its own buffer, with the two words of a pair
       in different banks, and never reads and writes in the same cycle. One cycle after
       ``seq_fft_abort``, no buffer of the aborted packet is owned by anything but the readout
   * - ``mgo_fft_own_chk``
     - Every owner code is legal. At most one buffer is in delay read. The capture writes only a buffer it owns or
       is granted in that cycle. The presented buffer stays in readout until the consumer's ready, and its
       descriptor does not change before then

The abort property is stronger than the interface requires (16 cycles). A presented buffer is not freed by an
abort because its consumer finishes it. With the properties unchanged and an extra assertion that no buffer is
ever in delay read, the bounded check fails after 6 cycles, so the capture path is reachable under these
assumptions. The transform and readout states lie more than 130 cycles from reset, which is beyond what the
bounded check reaches in reasonable time, so their reachability has not been shown by a trace.

Sequencer
---------

The formal top ``mgo_seq_formal`` leaves every input of ``mgo_seq`` free, with two exceptions. ``cfg_seq`` is held
at the value it has in the first cycle, because the configuration changes only at a commit with no packet open.
``egr_seq_slot_free`` is never high for a packet between its reserve and its close, as the egress guarantees.
The detector, fine timing, FFT, equalizer, header decoder and host can therefore raise any event in any cycle.

.. list-table:: Sequencer properties (``mgo_seq_flow_chk``)
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Asserted in every cycle
   * - Abort bound
     - From the cycle of an abort cause (a front-packet cause, or a host abort, soft reset request or disable
       while a packet is alive) until the state is listen, disabled or soft reset, or a new packet is acquired,
       at most ``AbortBound`` (64) cycles pass
   * - One reserve
     - A packet is reserved only when its previous reserve has been closed
   * - One close
     - A close is issued only for a reserved packet, so no packet is closed twice
   * - Abort record
     - ``seq_fft_abort`` and ``seq_eq_abort`` come only with the closing record of the same packet, and its cause
       is not End
   * - Pending close
     - A close is pending only for a packet that is alive
   * - Slot gate
     - The slot limits, flags, measurements and FFT limit hold whenever the slot gate enable is low

The bound has a wide margin. The same proof still passes with the bound lowered to 9 cycles and fails at 8,
with a trace in which the sequencer reaches listen 9 cycles after the cause because it stays in abort while the
closes of three older packets are served. The failing trace also shows that the abort path is reachable under
these assumptions.

Egress
------

The formal top ``mgo_egress_formal`` models the sequencer and the equalizer with these assumptions:

* a reserve takes a free slot, and a close ends an open reserve, never both for one packet in one cycle
* the equalizer pushes a tone only against a credit (it starts with ``EgressToneDepth`` and gets one back with
  every ``egr_eq_credit``)
* a tone is pushed only for a reserved packet, while ``eq_egr_pending`` of its packet is high
* once a closed packet's ``eq_egr_pending`` has been low, it stays low until the packet is reserved again
* tones are pushed in packet order, so after a tone of a newer packet no tone of an older packet follows

``m_axis_tready`` and all data fields are free. The scoreboard ``mgo_egress_order_chk`` follows one packet number,
chosen freely at reset, and keeps its own list of reserved packets in reserve order.

.. list-table:: Egress properties (``mgo_egress_order_chk``)
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Asserted in every cycle
   * - Record counts
     - When the first beat of the packet's record is shown, its tone and symbol counts equal the tones and
       symbols pushed for the packet, and exactly that many tone beats of the packet have been taken
   * - Record owed
     - A record beat of the packet is shown only after its close and before its last beat has been taken, so
       no record comes without a close and no close gives two records
   * - Tones before record
     - No tone beat of the packet is shown after the first beat of its record
   * - Record order
     - Every record beat belongs to the oldest reserved packet whose record has not left
   * - Slot after record
     - The slot is free again only after the record's last beat has been taken

Limits and omissions
--------------------

The egress properties are proved only to a bounded depth of 12 cycles. The unbounded engine (abc pdr) did not
converge on the egress: it reached no decision in 5 minutes with the full configuration, in 7 minutes with the
4-entry FIFO and 4-bit counters, and in 15 minutes on the reduced configuration with the record-count property
and the other four properties run apart. The bounded engines tried (smtbmc with yices, boolector and bitwuzla,
and abc bmc3) slow down sharply past about 12 cycles in both configurations, and none reached 18 cycles within 10
minutes. Twelve cycles cover a reserve, a few tones,
a close and the first record beats of one or two packets, with the output stalled or not. A fault that needs a
full tone FIFO is reached only in the reduced configuration, where the credits run out after four tones. The
reduced package is generated into ``build/formal/pkg/`` from ``rtl/mgo_pkg.sv`` by changing ``EgressToneDepth``
and ``ToneCountWidth`` only.

These parts are not proved formally and are left to simulation:

* the FFT at 256 to 1,024 points, and the transform results (the banks hold free values)
* the window schedule, the delay-read timing and every other data-dependent decision in the capture
* that every reserved packet is eventually closed and every close is eventually followed by its record, which
  are liveness properties (a packet has no bound on its length when the stall timeout is 0)
* the equalizer's own credit and pending logic, which the egress proof assumes
* resets in mid-operation, and the soft reset of the core while the egress keeps running

Concurrent versions
-------------------

Each formal property has a concurrent SVA twin on the same expression. The ``mgo_fft_chk`` ones run in every
simulation through the checker binds of ``rtl/mgo_chk.f``. ``mgo_fft_own_chk``, ``mgo_seq_flow_chk`` and
``mgo_egress_order_chk`` hold theirs in the ``else`` branch of ``ifdef FORMAL``. They are attached for simulation
by ``syn/formal/mgo_fft_own_bind.sv``, ``syn/formal/mgo_seq_flow_bind.sv`` and
``syn/formal/mgo_egress_order_bind.sv`` (one scoreboard per packet number), and run only in a build that lists
these files.
