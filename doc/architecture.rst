Martingale-OFDMRX architecture
==============================

The block is placed as ``mgo_ofdmrx`` and contains four ``mgo_rx_core`` receivers, the APB address split and the
reset synchronizer. The receivers share nothing else. Each receiver is built from the units below, which talk
through packed structs declared in ``mgo_pkg`` with a valid strobe, and a ready where the consumer can stall.

.. code-block:: text

   s_axis --> ingress --+--> detector --(trigger, coarse)--> sequencer
                        |                                      |
                        +--> derotator --> fine timing --(window, fine)
                                  |                            |
                                  +--> FFT capture --> buffers A/B --> FFT engine
                                                                  |
                               estimate store <-- channel estimator (LTS2)
                                      |                           |
                                      +--> equalizer <--> pilot tracking --(tracking, slips)--> derotator, capture
                                                |
                                             egress --> m_axis

Reset
-----

``rst_n`` passes the block's ``mgo_reset_sync`` in ``mgo_ofdmrx``, whose output resets the configuration block,
the egress and the ingress gap and equalizer credit counters of every receiver. Each receiver has a second
``mgo_reset_sync``, the core reset synchronizer, which resets the sequencer and the datapath. Its asynchronous
input combines the block reset with the soft-reset request, a flop of ``mgo_cfg`` that is set for exactly the
16 hold cycles. The request must stay a flop output because it reaches asynchronous resets, and a decode of the
soft-reset state would pulse when two of its bits change in one edge. ``make elab`` fails if any asynchronous
reset is driven through logic outside ``mgo_reset_sync``.

With ``test_en`` high, each synchronizer passes ``rst_n`` straight to its output and ignores the soft-reset
request, so that every reset pin is controlled from the port during scan.

Sample timing
-------------

The input carries at most 10 MS/s against an 80 MHz clock, so every unit sees a one-cycle sample strobe with at
least 8 cycles between strobes and can time-multiplex its arithmetic over that slot. The ingress enforces the slot
at the port by holding ``tready`` low for 7 cycles after each transfer. The receiver never backpressures its
source for any other reason. A sample that cannot be used in time is an overrun and aborts the packet.

Clock gating and listen power
-----------------------------

Every unit sits behind its own ``mgo_clock_gate``. The sequencer opens the detector's gate whenever the receiver is
enabled, and the gate shared by the ingress datapath, derotator and fine timing from the trigger until the last
window of the packet has been captured (and while a gain restore settles). The FFT gate is open while capture is
enabled or any buffer is owned. The channel estimator, pilot tracking, equalizer and egress are opened by the work
they own, not by the sequencer state. In listen only the input handshake, the detector, the sequencer and the APB
interface are clocked, and the detector gates its own per-sample pipeline with the sample strobe and its delay line
per bank. The configuration registers sit behind a gate opened by APB writes and commits.

Packet flow
-----------

The detector runs the delayed autocorrelation

.. math::

   P[n] = \sum_{i=0}^{W-1} r[n-i]\,r^*[n-i-L], \qquad
   R[n] = \frac{1}{2}\sum_{i=0}^{W-1} \left(|r[n-i]|^2 + |r[n-i-L]|^2\right)

on DC-blocked samples quantized to a few bits and fires when :math:`|P|^2 \ge T R^2` has held for K consecutive
samples. R covers both halves of the correlation, so the metric never exceeds one and does not rise at the
trailing edge of a packet, where the current half holds only noise. The sequencer takes the trigger in listen when the closing-record slot of the next packet number is free
and no gain step is settling. The coarse frequency is :math:`\angle P / (2\pi L)` turns per sample, first from the
window sum at the trigger and then from the correlation accumulated since the trigger, refreshed at every
short-preamble peak.

In acquire the derotator removes the coarse offset and fine timing correlates the derotated stream against the
host-loaded short-preamble period. The ingress removes DC exactly at 17 bits per part. Fine timing measures the
level of the 16 derotated samples that follow the trigger, and from the next sample on the derotator delivers the
packet in 16 bits per part at the input scale if that level is below 362 LSB rms per part, and at half the input
scale otherwise. A quiet packet keeps the precision of the input, and no sample of a loud one is clipped on its
way to the 16-bit FFT buffers. The first peak confirms the trigger, and only then does circular capture into an FFT buffer
start, so no SRAM is enabled by a false alarm that is never confirmed. Each short-preamble peak
restarts the search for the long-training peak, which must exceed a threshold scaled by the measured power. The
leading edge is the earliest of the D correlation magnitudes before the peak that reaches a programmed fraction of
the peak, and the LTS1 window starts a programmed advance before it. This places the window in the ISI-free part of
the guard even when a later path is stronger.

In train the second long training symbol is captured in window order into the other buffer while fine timing reads
the first one back from the circular buffer and accumulates

.. math::

   C = \sum r_2 r_1^*, \qquad P_1 = \sum |r_1|^2, \qquad P_2 = \sum |r_2|^2 .

The fine frequency :math:`\angle C / (2\pi N)` is added to the derotator before the first data window, and the
noise variance per derotated sample is :math:`\sigma_t^2 = (P_1 + P_2 - 2|C|)/(2N)`, which the record reports in
LSB² of the input (:math:`4\sigma_t^2` for a packet at half scale). The FFT transforms LTS2 and the channel estimator makes one pass over
its bins in ascending frequency order:

.. math::

   H_k = Y_k X_k^*, \qquad \hat H_k = \sum_j w_j H_{k+j}, \qquad
   \sigma^2 = N\sigma_t^2\,4^{-e_{LTS}}, \qquad g_k = \frac{1}{|\hat H_k|^2 + \sigma^2}, \qquad
   \rho_k = \frac{|\hat H_k|^2}{\sigma^2}

where the smoothing window shrinks from five to three to one tone where a neighbour is not a training tone. The
store receives :math:`\hat H_k^*`, :math:`g_k` and :math:`\rho_k` for every bin.

In track, data window m starts at :math:`s + 2N + m(N + CP) + CP` plus the net count of slips and inserts.
Capture alternates between the two buffers while the engine transforms the other one in place. The equalizer
first reads the pilots, :math:`c_k = Y_k \hat H_k^* P_k^*`, and pilot tracking removes the slope that its timing
loop predicts, takes the residual slope from the angle between the sums of the lower and upper halves of the
pilots, and the common phase from the slope-corrected sum. The data pass then outputs

.. math::

   Z_k = Y_k\,\hat H_k^*\,g_k\,e^{-j(\theta_0 + \theta_1 k)}\,2^{e_{data} - e_{LTS}}

for every data tone in ascending frequency order. The same :math:`\theta_0, \theta_1` feed a second-order loop.
Its carrier branch updates the derotator's tracking frequency and phase, and its timing branch accumulates the
drift and moves a window start by one sample when it passes half a sample. An update computed from symbol m takes
effect at the first sample of window m+2, never inside a window.

The sequencer counts the symbols issued for each packet and holds the data pass of symbol H+1 until the header
result arrives. It returns to listen as soon as the last window is captured, while the back end finishes the last
symbols.

Packets in flight
-----------------

Several packets can be alive at once: one in the front end and older ones finishing in the back end. Every
buffer, symbol descriptor, tone, tracking update and closing record carries its packet number, so an abort cancels
only its own packet's work, and records leave in packet order. The egress reserves a packet's record slot when
the trigger is taken, so a record can always be queued.

Units
-----

.. include:: units/ingress.rst
.. include:: units/detect.rst
.. include:: units/derot.rst
.. include:: units/finetime.rst
.. include:: units/fft.rst
.. include:: units/chanest.rst
.. include:: units/pilot.rst
.. include:: units/eq.rst
.. include:: units/egress.rst
.. include:: units/seq.rst

Implementation results
----------------------

.. include:: units/power.rst
.. include:: units/formal.rst
.. include:: units/synthesis.rst
