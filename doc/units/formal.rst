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

``make formal`` runs the proofs ``FORMAL_JOBS`` (4) at a time in ``build/formal/<unit>_<task>/`` and writes each
log to ``build/formal/<unit>_<task>.log``. It prints one ``PASS formal <unit> <task>`` line with the wall-clock
time of the proof, or a ``FAIL formal <unit> <task>`` line, per proof and exits nonzero if any proof fails, is
undecided, times out (900 s in SymbiYosys, 1800 s around it) or cannot run. Every script counts the assertions in the model before the proof starts, and the egress script
its assumptions as well, so a checker that drops out of the model fails the run instead of proving nothing.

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
     - Proved for all depths, 21 assertions, 1.5 to 9 minutes
   * - Sequencer
     - ``mgo_seq.sby prove``
     - abc pdr
     - Proved for all depths, 7 assertions, 0.5 to 6 minutes
   * - Egress
     - ``mgo_egress.sby prove_state`` and ``prove_entries_0_7`` to ``prove_entries_24_31``
     - smtbmc bitwuzla, induction
     - Proved for all depths with the 32-entry tone FIFO, 53 assertions under 8 assumptions, split into five
       tasks of 0.5 to 2.5 minutes

The ``bmc`` task of each script runs a short bounded check (24 cycles for the FFT and the sequencer, 12 for the
egress) that gives a readable trace when an assertion fails. ``make formal`` does not run it. The times are wall-clock
times of ``make formal`` and depend on the load of the machine.

Common setup
------------

Every formal top holds ``rst_n`` low in the first cycle and high afterwards, and the assertions are sampled while
``rst_n`` is high. Resets in mid-operation are left to simulation. Registers without a reset start from any value.

Two wrappers are replaced by formal models in ``syn/formal/``:

* ``mgo_sram_sp`` returns a free value on ``rdata`` in every cycle, so the buffer contents are unconstrained and
  only the control is proved. The FFT data path above the banks stays in the model.
* ``mgo_clock_gate`` passes the clock through. The sequencer proof asserts that every flop behind the slot clock
  gate holds its value whenever the gate enable is low, so the open gate stores exactly what the gated clock would.

The two-port wrapper ``mgo_sram_tp`` of the egress tone FIFO is not replaced. The proof reads its behavioural
array and read register, so the tones held in the FIFO are part of the proved state.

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

The formal top ``mgo_seq_formal`` leaves every input of ``mgo_seq`` free, with two exceptions. ``cfg_seq`` and
``cfg_fft`` are held at the values they have in the first cycle, because the configuration changes only at a
commit with no packet open.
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
     - ``seq_eq_abort`` comes only with the closing record of the same packet, and its cause is not End
   * - Drop before record
     - A closing record is issued exactly one cycle after ``seq_fft_abort``, for the packet that it named
   * - Pending close
     - A close is pending only for a packet that is alive
   * - Slot gate
     - The slot limits, flags, measurements and FFT limit hold whenever the slot gate enable is low
   * - Failure first
     - No candidate is started in a cycle in which it fails (``ft_seq_candidate_fail`` outside its
       ``seq_ft_candidate`` cycle)
   * - Overrun take
     - An overrun of the front packet in the header wait with a candidate pending, and no failure, host request,
       header timeout or input stall in that cycle, starts a new front packet without closing the older one
   * - No drain at an overrun take
     - A take in TRACK in the cycle of a front overrun starts no window drain
   * - Release without candidate
     - ``seq_ing_restore`` and ``seq_ft_stop`` come only with no candidate pending

Each of the four header-wait properties fails when the rule it checks is removed from a copy of the
sequencer (a failed candidate started, the overrun take limited to a searching candidate, a window drain at the
overrun take, a restore with the candidate kept), which shows that their cases are reachable under these
assumptions.

The bound has a wide margin. The same proof still passes with the bound lowered to 9 cycles and fails at 8,
with a trace in which the sequencer reaches listen 9 cycles after the cause because it stays in abort while the
closes of three older packets are served. The failing trace also shows that the abort path is reachable under
these assumptions.

Egress
------

The formal top ``mgo_egress_formal`` connects ``mgo_egress`` to two checkers. ``mgo_egress_env_chk`` models the
sequencer and the equalizer as the egress sees them, and its rules are the assumptions of the proof:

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
   * - Tones behind older records
     - A tone beat is shown only for the oldest reserved packet whose record has not left, so a newer packet's
       tones wait behind the record of every older packet

These six properties are not inductive on their own, so the proof is an induction of depth one over them and
the invariants below, which tie the state of both checkers to the state of the egress. The base case checks every
assertion in the reset state, and the induction step shows that a state meeting all of them, with any inputs that
the assumptions allow, leads to a state that meets them again. The properties therefore hold at every depth. The
assertions are immediate assertions in ``always_comb``, so each one constrains the state of its own cycle.

.. list-table:: Egress invariants
   :header-rows: 1
   :widths: 30 70

   * - Invariant
     - Asserted in every cycle
   * - Reserve order (``env``)
     - At most four packets lie between the send and reserve pointers, with the queue pointer between them.
       Packets before the queue pointer are queued, the others open or closed, none is listed twice, and a slot
       is in use exactly when its packet is listed
   * - Model (``env``)
     - The model's open flag matches an open slot, a closed or queued slot is closed in the model, a queued or
       freed packet has drained, and the model's age relation between two packets in use matches the reserve
       order
   * - Credits (``env``)
     - The credits left, the tones in the FIFO and a credit on its way back add up to ``EgressToneDepth``, and
       the FIFO count matches its pointers
   * - FIFO head (``env``)
     - While the FIFO holds a tone, the RAM's read register, which presents the head, equals the array word at
       the read pointer
   * - Tone blocks (``env``)
     - The model keeps, for every packet with tones in the FIFO, their number and the start and end of their
       block, counted from the FIFO head. A block is as long as its count and ends inside the filled part, the
       block of a packet that may still push ends at the last filled entry, every block lies behind the blocks
       of the older packets, and the entry at the head belongs to a block that starts there. A packet older than
       one with tones held has pushed its last tone, and a tone in the output register belongs to the oldest
       packet
   * - Tone entries (``env``)
     - Every filled entry of the FIFO belongs to a packet with tones held and lies inside the block of that
       packet. This is one assertion per entry, 32 in all
   * - Record (``env``)
     - A record beat is in the output register exactly while the record machine runs. It belongs to the oldest
       packet, which is queued and has no tone left in the FIFO, its bin is the beat number, ``tlast`` marks the
       last beat, and the first beat holds the packet's tone and symbol counts
   * - Counts (``order``)
     - The scoreboard's tone and symbol counts equal those of the packet's slot, and the tones pushed equal the
       tones taken plus those in the FIFO and the output register
   * - Owed and sent (``order``)
     - A record is owed exactly while the slot is closed or queued. Once a record beat has been shown, the slot
       is free or the packet's record is being sent
   * - Order (``order``)
     - The scoreboard's list of reserved packets equals the egress reserve order

The proof runs at the shipped depth of 32 entries and reads ``rtl/mgo_pkg.sv`` unchanged. The tone invariants
are written so that the induction step stays small as the FIFO grows. Each entry is compared with the block of its
own packet only, and each block with the blocks of the other packets. The block bounds are registers of the model
that move by one entry with each pop or push, so that the solver never has to relate sums or pointer
differences across all entries. Note that the solver time depends strongly on this form: with every entry checked
against the head pointer of every packet, the same induction did not finish within 25 minutes.

``make formal`` splits the induction step into five tasks, each of which proves a share of the assertions, its
goals. ``prove_state`` proves the 21 assertions other than the entry checks, and ``prove_entries_0_7`` to
``prove_entries_24_31`` prove eight entry checks each. In every task the other assertions become assumptions one
cycle late (``chformal -delay 1`` and ``-assert2assume``), so the induction step assumes all 53 assertions in its
first cycle, as the full step does, and proves the task's goals in the second. The five steps together therefore
make up the induction step of all 53 assertions. In the reset cycle a delayed assumption constrains only its own
delay register, so the base case is unchanged. No task on its own proves anything, and ``make formal`` passes only
when all five pass. The ``prove`` task runs the same induction as one query, which took 13 minutes under load
against 2.5 minutes for the slowest of the five.

Three deliberate test bugs show that the egress proof is not vacuous. ``make formal-faults`` applies each one to
its own copy of ``rtl/`` and ``syn/formal/`` (``syn/formal/faults.sh``), runs the ``prove_state`` and ``bmc``
tasks of ``mgo_egress.sby`` on the copy at 32 entries, and fails unless both tasks end with a failed assertion.

.. list-table:: Deliberate test bugs of ``make formal-faults``
   :header-rows: 1
   :widths: 40 60

   * - Bug
     - Result
   * - ``head_other_pkt`` tied low, so a newer packet's tones are not held at the FIFO head
     - The induction step fails, and the ``bmc`` task finds a trace of 5 cycles in which a newer packet's tone
       leaves before the older record
   * - The slot's tone count frozen
     - The induction step and a 3-cycle trace break the scoreboard counts
   * - A pop makes the FIFO read the entry at its write pointer instead of the one behind the head
     - The induction step and a 6-cycle trace break the FIFO head invariant

The monolithic ``prove`` task fails on the first two as well.

Limits and omissions
--------------------

These parts are not proved formally and are left to simulation:

* the FFT at 256 to 1,024 points, and the transform results (the banks hold free values)
* the window schedule, the delay-read timing and every other data-dependent decision in the capture
* that every reserved packet is eventually closed and every close is eventually followed by its record, which
  are liveness properties (a packet has no bound on its length when the stall timeout is 0)
* the equalizer's own credit and pending logic, and the sequencer's reserve and close rules, which the egress
  proof assumes and simulation checks
* resets in mid-operation, and the soft reset of the core while the egress keeps running

Concurrent versions
-------------------

Each formal assertion has a concurrent SVA twin on the same expression, in the ``else`` branch of ``ifdef
FORMAL``. The ``mgo_fft_chk`` twins run through the checker binds of ``rtl/mgo_chk.f`` and in the FFT unit test.
``mgo_fft_own_chk``, ``mgo_seq_flow_chk``, ``mgo_egress_env_chk`` and ``mgo_egress_order_chk`` are attached by
``syn/formal/mgo_fft_own_bind.sv``, ``syn/formal/mgo_seq_flow_bind.sv``, ``syn/formal/mgo_egress_env_bind.sv``
and ``syn/formal/mgo_egress_order_bind.sv`` (one scoreboard per packet number), which ``rtl/mgo_chk.f`` also
lists, so they run in every top-level test and in the listen-power test. The egress unit test binds the two egress
checkers as well. The 32 entry checks of the egress share one concurrent twin on their conjunction. The egress
assumptions are concurrent assertions in simulation, where they check the real sequencer and equalizer.
