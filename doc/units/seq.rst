Sequencer and configuration
===========================

The sequencer (``mgo_seq``) runs the packet flow of one receiver. It takes detector triggers, starts and stops
the front-end units, opens their clock gates, counts data symbols against the length returned by the header
decoder, decides every abort and sends exactly one closing record per packet to the egress. The configuration
block (``mgo_cfg``) is the APB slave of the receiver. It holds the shadow and active registers, the tables, the
interrupt logic and the soft-reset sequence. The register map is given in the interface specification.

States
------

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - State
     - Meaning
   * - DISABLED
     - CTRL.ENABLE is low. The input is not accepted and nothing but the sequencer and APB logic is clocked
   * - LISTEN
     - Only the detector runs. A trigger starts a packet. After a packet that ended with a candidate of its
       header wait pending, the front end runs on until that candidate answers
   * - ACQUIRE
     - A trigger has been taken. Waits for the short-preamble confirmation and the LTS1 window
   * - TRAIN
     - The window is decided. Waits for ``fft_seq_lts_done``
   * - TRACK
     - Data windows are captured until the last window of the packet, or until a newer packet is taken while the
       packet only waits for its header result
   * - ABORT
     - Closing records of aborted packets are being sent. Lasts a few cycles
   * - SOFT_RESET
     - A soft reset has been requested. Open packets are aborted and the sequencer waits for an idle back end

The packet in ACQUIRE, TRAIN or TRACK is the front packet (``seq_x_front_pkt``). A packet stays open after it
leaves the front, until the equalizer reports its last symbol or, for a packet that left to wait for its header
result, until that result closes it. Up to four packets can be open, one per egress record slot, and packet ids
are taken modulo 4.

Packet start
------------

In LISTEN a trigger is taken when ``det_seq_trigger`` is high, ``egr_seq_slot_free`` is set for the next id, the
ingress is not gain-busy, no gain restore is in progress and no detector take or clear is being issued in that
cycle (the trigger level is stale until the detector has seen it). A trigger that is not taken leaves the detector
armed, because ``seq_det_take`` is not sent. The start sequence is:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Outputs
   * - t + 1
     - ``seq_det_take``, ``seq_cfg_trigger``, ``seq_egr_reserve`` with the new id, state ACQUIRE
   * - t + 2
     - ``seq_ing_start``, ``seq_derot_start`` and ``seq_ft_start`` together, one cycle after the take so that the
       detector has latched its DC estimate
   * - later
     - ``seq_derot_coarse_load`` one cycle after the first ``det_seq_coarse_valid`` that follows the take (the
       detector's estimate of the trigger) and one cycle after every ``ft_seq_coarse_valid`` in ACQUIRE, with the
       value on ``seq_derot_coarse_freq`` in the load cycle. Later detector refreshes are not loaded, and a
       fine-timing refresh in the cycle of ``seq_ft_start`` or the cycle before it belongs to the previous packet
       and is ignored. A value that arrives while a start is in flight is loaded one cycle after the start pulses.
       The load is never in the cycle of ``seq_derot_start``

``seq_fft_circ_start`` follows the first ``ft_seq_confirm`` by one cycle. ``ft_seq_window_valid`` moves the state
to TRAIN and ``fft_seq_lts_done`` to TRACK. An ``fft_seq_overrun`` before the circular capture start of the front
packet comes from the capture of an older packet and is ignored.

**Take in TRACK.** While the front packet is in TRACK with at least H windows captured and no accepted header
result (the header wait), a trigger that passes the LISTEN rules is taken as a preemption candidate (see
Preemption). The front packet keeps capturing windows while the candidate searches. The newer packet is taken in
TRACK when, with the result still missing, either the candidate is confirmed by its own short-preamble peaks or
any ``fft_seq_overrun`` of the front packet arrives while the candidate is pending, from the cycle after its take
on. An overrun means that the packet cannot capture another window before its result, because its symbols H and
later hold both buffers or, with the output stalled, its symbol H − 1 still holds one. The start sequence is the
one of a promoted candidate, without ``seq_ing_restore`` or ``seq_ft_stop``, so the AGC step sum carries into the
new packet. The older packet becomes the waiting packet. One cycle after the take, ``seq_fft_window_limit`` is set
to H with ``seq_fft_limit_valid``, so that its capture ends after the window in progress, and
``seq_eq_limit_final`` of the waiting packet is raised with its limit left at H. The equalizer then drops symbols
H and later of that packet (windows captured before the take) and frees their buffers for the newer packet.
Whether the packet ends is decided by its own result-accepted flag, not by the final flag, so symbol H − 1 alone
does not end it. The waiting packet's header timer continues from the value it had at the front.

The FFT cannot drop a packet's windows from a given number on. ``seq_fft_abort`` frees every buffer of the
packet except the one in readout, including header windows not yet read, and the checker ties it to a closing
record, so it is not used at the take. The windows beyond the header are released by the equalizer drop instead,
each after its transform. A window is transformed before the next one is captured, so at the take at most one
window beyond the header is still to be transformed, which takes at most 5,201 cycles at N = 1,024 (650 samples
at 10 MS/s, ``make test-fft``). That is less than the N samples from the start of the newer packet's LTS1 window
to its LTS2 window, the first point at which the newer packet needs the second buffer. This bound assumes that
the output is ready. With the output stalled, symbol H − 1 and the dropped windows behind it leave the buffers
only as the output drains, as for any packet. A window of the waiting packet still in capture is released by the
newer packet's ``seq_fft_circ_start``.

Only one packet waits at a time. No candidate is taken in the header wait while a packet waits, and candidates
are allowed again from the cycle after the waiting packet's result is accepted or its close is decided. A
waiting packet is closed at the latest at the newer packet's ``fft_seq_lts_done`` (see Symbol counting), before
that packet can reach its own header wait, so the refusal cannot apply in TRACK. A packet whose result with
L = H has been accepted while its symbol H − 1 is still being equalized no longer waits. It finishes like any
older packet in the back end, and a trigger can be taken over the front packet meanwhile.

``seq_det_hdr_wait`` is high while the front packet is in TRACK, has captured its header windows and has no
accepted result, the state in which a trigger is taken as a candidate in TRACK. A candidate taken in the wait
does not end it. It ends with the accepted result. The detector holds its DC filter at the ingress's DC estimate
meanwhile when that estimate is a block mean.

Symbol counting
---------------

At the start, ``seq_eq_limit[p]`` is H (HDR_CFG.HEADER_SYMBOLS) with ``seq_eq_limit_final[p]`` low, so the equalizer
holds symbol H until the header result is accepted. Symbols are numbered from 0, so symbols 0 to H − 1 carry the
header and symbol H is the first symbol after it. A result is accepted in two cases: in TRACK for the front packet,
before a result has been accepted for it, when ``hdr_packet`` equals the front id, and in any state for the waiting
packet, while it is open and before a result has been accepted for it, when ``hdr_packet`` equals the waiting id.
Anything else is discarded. An accepted result with ``hdr_ok`` low aborts with HEADER_ERROR, a length below H or
above HDR_CFG.MAX_LENGTH with BAD_LENGTH. A valid length L sets ``seq_eq_limit[p]`` to L with the final flag and
``seq_fft_window_limit`` to L with ``seq_fft_limit_valid``, both one cycle after the result.

The front packet leaves TRACK for LISTEN at the ``fft_seq_window_done`` whose count reaches L, or at once when
the result arrives after L windows were already captured (a header-only packet, for example). The FFT limit
stays valid after the packet leaves, until the next ``seq_fft_circ_start``, so a window still in capture is the
last one. Until that window ends the front gate stays open (window drain): the drain ends at the next
``fft_seq_window_done``, an overrun, the next circular capture start, the closing record of the packet, an input
stall or 1,282 input samples (N + N/4 + 2 at N = 1,024), whichever comes first. A take in TRACK on a
confirmation starts the same drain for the waiting packet. A take on an overrun starts none, because the capture
has stopped at the overrun and no window end follows. Triggers are taken during a drain.

A packet ends with an END record at ``eq_seq_symbol_done`` for symbol L − 1. If symbols 0 to H − 1 are already
done when a result with L = H is accepted (also in the same cycle), the END record is sent at once.

Every record carries the accepted length L, or no length if no result was accepted. An abort cause can arrive
after the last tone of symbol L − 1 was issued and before its ``eq_seq_symbol_done``, which follows the tone out of
the equalizer pipeline. The sequencer then closes the packet with the abort cause and ignores the late done. The
equalizer completes that symbol, and the egress turns the record into an END record because the packet has L
symbols (see the Egress document, section Closing records).

The header timeout counts cycles from the ``eq_seq_symbol_done`` of symbol H − 1 and fires after HDR_TIMEOUT
cycles (zero disables it). An ``fft_seq_overrun`` that arrives while the result of the front packet is pending
after symbol H − 1 is done is reported as HEADER_TIMEOUT, because the held symbol H is what blocks the buffer.
With a candidate of the header wait pending it takes the newer packet instead (see Packet start).

The waiting packet has its own buffer rule. It is closed with HEADER_TIMEOUT at the ``fft_seq_lts_done`` of a
newer front packet in TRAIN if its result has not been accepted by then (a result in the same cycle is applied
instead). From that point the newer packet needs the back end, and its tones would wait behind the waiting
packet's record in the egress. With HDR_TIMEOUT = 0 it is also closed with HEADER_TIMEOUT when the front packet is
aborted by a cause of its own without a candidate to promote, because no later packet would then close it. So
a lost or foreign result never leaves a packet open, whatever HDR_TIMEOUT is.

Aborts and closing records
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 20 26 54

   * - Cause
     - States
     - Rule
   * - NOT_CONFIRMED, NO_LTS
     - ACQUIRE, TRAIN
     - ``ft_seq_abort`` with its cause
   * - PREEMPTED
     - ACQUIRE, TRAIN, TRACK
     - ``ft_seq_candidate_confirm`` of a pending candidate. In TRACK only for a candidate of the header wait
       once the front packet's result with a valid length above H has been accepted, and not in the cycle in
       which the packet leaves TRACK with its last window
   * - HEADER_ERROR, BAD_LENGTH
     - TRACK
     - Accepted header result, see above
   * - HEADER_TIMEOUT
     - TRACK
     - Timer, or overrun while the result is pending after symbol H − 1 and no candidate is pending
   * - OVERRUN
     - ACQUIRE, TRAIN, TRACK
     - ``fft_seq_overrun``, in the header wait only while no candidate is pending
   * - INPUT_STALL
     - ACQUIRE, TRAIN, TRACK
     - STALL_TIMEOUT cycles without ``ing_seq_sample_valid`` (zero disables it)
   * - HOST_ABORT
     - any
     - ``cfg_seq_host_abort``, ``cfg_seq_enable`` low, or ``cfg_seq_soft_req``, for every open packet
   * - PREEMPTED, HEADER_ERROR, HEADER_TIMEOUT, BAD_LENGTH
     - any, waiting packet
     - Result with a valid length above H, result with ``hdr_ok`` low, timer or buffer rule (see Symbol
       counting), or a bad length. A result with L = H gives the END record once symbol H − 1 is done

When several causes hit the front packet in one cycle, the lowest cause code is used. An END in the same cycle as
an abort cause wins. A packet that already has its record pending takes no further cause.

Each decided close is queued in a per-slot pending bit. One pending close is served per cycle, oldest id first.
In the serve cycle the packet stops being open and ``seq_fft_abort`` names it. One cycle later
``seq_egr_close_valid`` sends the record, with the window start on ``seq_egr_close_window`` and, for an abort,
``seq_eq_abort`` for the same packet. ``seq_fft_abort`` comes with every close, so that the FFT drops a window
captured beyond an ended packet's length before the receiver counts as idle. A normal end finds nothing of its
packet left in the FFT. The record is sent two cycles after its cause. An abort of the front packet also pulses
``seq_ft_stop`` one cycle after the cause. Only the named packet's work is cancelled, so an older packet that
finishes in the back end is not touched. The sequencer returns to LISTEN (or DISABLED) at most 2 + 4 cycles after
a cause, far inside the 64-cycle bound.

Preemption
----------

In ACQUIRE and TRAIN, and in the header wait of TRACK, a trigger that passes the take rules is taken as a
candidate: ``seq_det_take`` is sent, but no slot is reserved and the packet id does not advance. The front
packet keeps loading the fine-timing coarse refreshes in ACQUIRE and keeps capturing its windows in TRACK. The
first ``det_seq_coarse_valid`` that follows the take by two cycles or more is the candidate's estimate and starts
the candidate search with ``seq_ft_candidate``. A trigger on the packet's own content, for example on the
periodic training field or on the cyclic prefixes of its data symbols when DET_CFG.LAG equals N, therefore ends
the packet only if the candidate's own short-preamble test also passes on that content.

* ``ft_seq_candidate_confirm`` in ACQUIRE or TRAIN, or in TRACK after the front packet's result with a valid
  length above H was accepted: the front packet is closed with PREEMPTED, the candidate gets the next id and
  its reserve in the same cycle, and it starts as a new packet in ACQUIRE (start pulses one cycle later, coarse
  load one cycle after those).
* ``ft_seq_candidate_confirm`` in the header wait: the take in TRACK (see Packet start). The candidate gets the
  next id and its reserve in the same cycle and starts as above, and the front packet becomes the waiting
  packet.
* ``ft_seq_candidate_fail``: the candidate is dropped. Nothing was reserved, so the egress needs no unreserve.
  The detector stays disarmed until it re-arms by itself.
* The front packet fails while a candidate is pending (NOT_CONFIRMED, NO_LTS, OVERRUN or INPUT_STALL, and in
  TRACK also HEADER_ERROR, BAD_LENGTH and the header timer): the front packet is closed with its cause and the
  candidate starts as a new packet, as on a confirmation. This covers a false alarm followed by a real packet.
  A failure in the cycle of the cause is applied first, so the candidate is dropped and not started. An overrun
  in the header wait with a candidate pending is not a cause but the take in TRACK.
* The front packet enters TRACK from TRAIN, or is aborted by the host: the candidate is dropped and a late
  answer is ignored.

A candidate of the header wait can outlive its packet. When the front packet leaves TRACK with its result
accepted (L = H, or its last window captured) while the candidate is pending, the packet finishes in the back
end like any older packet, and the state goes to LISTEN with the candidate kept. ``seq_ing_restore``,
``seq_ft_stop`` and the detector clear are held back, the front gate stays open, and no trigger is taken, until
the candidate answers:

* ``ft_seq_candidate_confirm``: the candidate gets the next id and its reserve and starts in ACQUIRE as on a
  take in TRACK, with its estimate and the AGC step sum of the older packet. A confirmation in the cycle in
  which the packet leaves TRACK starts it the same way.
* ``ft_seq_candidate_fail``: the end of the front end follows as it would have at the packet's end
  (``seq_ing_restore``, ``seq_ft_stop``, the front drain and, after the restore, ``seq_det_clear``).
* Host abort, disable or soft reset: the candidate is dropped and the end of the front end follows.

A real packet whose trigger was taken during the header wait therefore starts at its candidate's confirmation
whatever the older packet's result does meanwhile. The wait is bounded by the candidate's own search, whose
failure comes CONFIRM_PERIODS × L results after its ``seq_ft_candidate`` plus hidden ones, and no earlier than 2L
+ 1 results after an untested one (see the Fine timing document, section Preemption candidate). At N = L a
candidate on a cyclic prefix holds the front gate open for up to that long after a packet, and commits wait for
it.

Fine timing keeps searching a candidate that the sequencer dropped at the entry to TRACK until its answer or the
next ``seq_ft_candidate``, and that answer can arrive in the cycle of the next ``seq_ft_candidate``. The
sequencer therefore ignores a candidate answer in the cycle in which it pulses ``seq_ft_candidate``.

Gain restore and clock gates
----------------------------

When the front packet leaves the front for any reason other than a preemption or a take in TRACK,
``seq_ing_restore`` and ``seq_ft_stop`` pulse, or for a packet that leaves with a candidate of its header wait
pending, when that candidate fails or is dropped. Triggers are then ignored for 4 cycles and for as long as ``ing_seq_gain_busy`` is high.
If the ingress was busy, ``seq_det_clear`` pulses when it settles. ``seq_det_clear`` also pulses on the step
from DISABLED to LISTEN, which covers enable and the end of a soft reset.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Gate enable
     - Condition
   * - ``seq_x_det_en``
     - CTRL.ENABLE or state not DISABLED
   * - ``seq_x_front_en``
     - ACQUIRE, TRAIN or TRACK, a pending candidate, any start, stop, restore or coarse-load pulse, 4 cycles
       after a restore, ``ing_seq_gain_busy`` and a window drain. After a take from LISTEN the gate opens with the start pulses, not in the first
       ACQUIRE cycle, because the ingress drops a strobe left in its pipeline only in the start cycle
   * - ``seq_x_capture_en``
     - From the circular capture start until the front packet leaves, and with ``seq_fft_circ_start`` or
       ``seq_fft_abort``. A capture that runs on after its packet left keeps the FFT clock with its own busy flag

``seq_ing_accept`` is high while CTRL.ENABLE is set and the state is neither DISABLED nor SOFT_RESET.

Commit and soft reset
---------------------

``seq_cfg_commit_ok`` is high in LISTEN (except in a cycle that takes a trigger, and while a candidate is
pending) and in DISABLED, with no open packet, an idle back end, no gain restore and no gain step in progress. The configuration block copies the
shadows in the first such cycle after CTRL.COMMIT, unless a soft reset is in progress.

CTRL.SOFT_RESET raises ``cfg_seq_soft_req``, which stays high until ``seq_cfg_soft_ready``. The sequencer enters
SOFT_RESET, aborts every open packet with HOST_ABORT, and raises ``seq_cfg_soft_ready`` once no packet is open, the
back end is idle and any gain restore has settled. The configuration block then holds ``cfg_x_soft_reset`` for 16
cycles and waits 2 more for the core reset synchronizer. If CTRL.ENABLE is set it then also waits for the
sequencer to leave DISABLED (one cycle), so STATUS goes from SOFT_RESET straight to LISTEN. Packet ids restart at 0
after a soft reset.

Measurements
------------

The measurements of each packet are kept in its slot and travel with its closing record. The coarse frequency is
the value of the last coarse load, the fine frequency and noise are taken at ``ft_seq_fine_valid``, and the power
at every ``ing_seq_power_valid`` in ACQUIRE, so the last update before the window decision is kept. Fields the
packet did not reach are zero.

The window start counts ``ing_seq_sample_valid`` pulses from the last step from DISABLED to LISTEN (32 bits,
wrapping). In the cycle of ``seq_ing_start`` the sequencer notes the count of the next sample, the first one the
derotator numbers 0, because a sample strobed in the start cycle is not passed on. At ``ft_seq_window_valid`` it
adds ``ft_seq_window_start`` + 2N + CP (N and CP from the active FFT_CFG on ``cfg_seq_fft``), the derotator index
of data window 0. The slot takes the value at the first ``fft_seq_window_done`` of the packet in TRACK.

Listen power
------------

The slot storage (limits, final flags, FFT limit, measurements and window starts) sits behind a clock gate
inside the sequencer that opens only for the cycles that write it. In listen the input sample count is the only
register that changes, once per sample. In the configuration block, shadows, active copies and the tap and
pilot tables sit behind a gate opened by APB writes to them and by commits, and interrupt status, measurements and
counters behind a gate opened by their events and by APB writes. Flop bits after elaboration with Yosys (``proc``,
``flatten`` and ``opt``):

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Unit
     - Free-running clock
     - Gated
   * - ``mgo_seq``
     - 259
     - 729
   * - ``mgo_cfg``
     - 22
     - 3,584

``test_en`` opens both internal gates, like every other gate of the receiver, and a soft reset with ``test_en``
high leaves the sequencer in SOFT_RESET until ``rst_n``.

Checkers
--------

``mgo_seq_chk`` asserts legal states, a reserve only on a free slot, one close per reserve, that no close stays
pending and no ABORT state lasts 64 cycles, that every equalizer abort comes with its abort record and every
record one cycle after the FFT drop of its packet, that a waiting packet has its final equalizer limit at H and
no END without an accepted result, takes only after a trigger, open gates for every command, start pulses
together, commits only in LISTEN or DISABLED without open packets, and no input acceptance while disabled or in
soft reset. For the header wait it asserts that a take in TRACK comes only with a pending candidate and its
confirmation or an overrun, that a candidate is taken in TRACK only in the wait, that PREEMPTED in TRACK comes
only with a confirmation after the result, that no answer is taken in the cycle of ``seq_ft_candidate``, and
that a candidate pending at its packet's end is kept, with the front gate open, commits held and no trigger
taken. ``mgo_seq_flow_chk`` asserts, in simulation and in the proof, that a failed candidate is never started,
that an overrun in the wait with a candidate pending starts the newer packet, that a take on an overrun starts no
window drain, and that ``seq_ing_restore`` and ``seq_ft_stop`` never come with a candidate pending.
``mgo_cfg_chk`` asserts the APB request rules, PSLVERR only in the completing cycle, at most one wait state and
exactly the address-determined timing, no meeting of the host and the back end on the tone table, commits only in
allowed cycles, no change of the active configuration without a commit, a 16-cycle soft reset and
``irq = |(IRQ_STATUS & IRQ_MASK)``.

Unit tests
----------

``make test-seq`` drives the sequencer directly with an egress slot model and a scoreboard that pairs every
reserve with one close. Its directed cases cover every state transition, every abort cause in each state where it
can arrive, stale and foreign header results, header-only packets (result after extra windows, with and without a
window in capture, the window drain by count and a trigger taken during it, before the last header symbol and in
the same cycle), simultaneous causes, an overrun before the circular capture start, an abort in the cycle of the
last symbol and one before its done (one record with the accepted length, the late done ignored), the accepted
length on records, host abort of a finishing packet, preemption confirmed in ACQUIRE and in TRAIN, a failed
candidate, promotion of a candidate after a failed front packet, gain restore, trigger refusal (TRACK before the
header windows and after the result, no free slot, gain busy), the coarse sources (the detector's estimate of the
take, fine-timing refreshes in ACQUIRE, also with a candidate pending, none in TRAIN or in the start cycles), and
soft reset from TRACK and from DISABLED. The take in TRACK is covered with every result of the waiting packet (END
before and after its last header symbol, PREEMPTED, HEADER_ERROR, BAD_LENGTH, HEADER_TIMEOUT), a newer packet
aborted first, the close of the waiting packet at the newer packet's LTS2 followed by a take over that packet, a
take allowed while an older packet with an accepted result finishes its header symbols, host abort and soft reset
with a packet waiting. Every take in TRACK goes through a candidate that the bench confirms at least one cycle
after ``seq_ft_candidate``. The candidate of the header wait has its own cases: a failure that leaves the packet
waiting, a result with L = H while the candidate searches followed by its confirmation (no restore, stop or
trigger take meanwhile, the front gate open and commits held) or its failure (restore and stop then), a host abort
with a candidate kept past its packet's last window, a confirmation in the cycle of the last window and in the
cycle of an L = H result (END and a start), a confirmation after a longer result (PREEMPTED in TRACK), an overrun
before the candidate's estimate and one while it searches (the take, no window drain), a failure in the cycle of
an overrun and of a header error (no start), a header error with the candidate searching (a start), and an answer
in the cycle of ``seq_ft_candidate`` (ignored). Two cases cover the buffers of a waiting packet. In the first,
windows H and H + 1 are captured before the take and the decoder answers after the newer packet's circular capture
start. The bench checks that the equalizer limit of the waiting packet is final at H from the cycle after the
take, that no FFT drop is sent for it and that symbol H − 1 alone does not end it. In the second, HDR_TIMEOUT is 0
and the waiting packet's result is lost or sent with another packet number. It stays open while the newer packet
trains and is closed with HEADER_TIMEOUT at that packet's LTS2, or at once when the newer packet is not confirmed.
A random phase on the runner's fixed seed then sends 400 packets down random paths (abort in any front state by
any cause that can arrive there, a header result in TRACK that ends the packet, aborts it or is stale, or a take
in TRACK followed by a random result for the waiting packet or the newer packet's LTS2), and checks each record's
cause against the injected event. Every record is also checked for its coarse word (the last value loaded), its
window start (from the bench's own sample count) and its FFT and equalizer abort pulses. The run passes with 514
packets, each closed once, 19 of them taken in TRACK in the random phase, and every cause produced at least 3
times.

``make test-cfg`` is a C++ testbench that takes every offset, field mask and reset value from
``sw/mgo_ofdmrx_regs.h``. It checks reset values, an access started in reset and one in the first cycle after
reset, RW masks and byte strobes of every configuration register, read-only and unmapped addresses, the wait
states by address, all tables through APB and the unit ports, table refusal in every non-open state, commit
timing and the write in the copy cycle, every interrupt event with mask and W1C (including an event in the clear
cycle), measurement registers and counters, host abort, and a soft reset with the first access after it. It
passes.
