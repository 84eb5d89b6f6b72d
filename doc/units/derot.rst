Derotator
=========

The derotator (``mgo_derot``) removes the carrier offset from the DC-free sample stream and numbers the samples
of the packet. It keeps a 32-bit phase accumulator that advances by the total frequency word at every sample and
rotates each sample by minus the accumulated phase in a pipelined CORDIC (``mgo_cordic``, 16 iterations, one
iteration per register stage). Every input sample gives exactly one output sample, in order, a fixed 25 cycles
after its input strobe. Samples still in the pipeline when ``seq_derot_start`` arrives belong to the previous
packet and are dropped, so the first output after a start carries index 0.

Frequency terms
---------------

The frequency word is the sum of three terms, each a ``freq_t`` (turns per sample times 2\ :sup:`32`):

.. list-table::
   :header-rows: 1
   :widths: 18 32 50

   * - Term
     - Loaded by
     - Cleared by
   * - Coarse
     - ``seq_derot_coarse_load`` with ``det_derot_coarse_freq``
     - Reset only
   * - Fine
     - ``ft_derot_fine_valid`` with ``ft_derot_fine_freq``
     - ``seq_derot_start``
   * - Tracking
     - A pending tracking update, at the first sample of its window
     - ``seq_derot_start``

A coarse or fine load replaces its term at once. A tracking update (``pilot_derot_track_valid``) is accepted only
if ``pilot_derot_track_pkt`` equals the packet given with the last ``seq_derot_start``. It is held pending, and a
later update replaces a pending one. The pending update is applied to the input sample whose index equals
``fft_derot_window_start`` while ``fft_derot_window_valid`` is high. From that sample on the tracking term is
``pilot_derot_track_freq``, and ``pilot_derot_track_phase`` is added once to the phase of that sample and of every
later one. An update is never applied to the sample whose strobe coincides with ``seq_derot_start``, and an update
that arrives in the cycle of a strobe takes effect from a later window only.

``derot_x_freq`` shows the total frequency word used for the most recent sample. It changes 3 cycles after that
sample's input strobe.

Phase and rotation
------------------

Sample n of the packet (n = 0 for the first sample after ``seq_derot_start``) is rotated by the phase

.. math::

   \phi[0] = a[0], \qquad \phi[n] = \phi[n-1] + f[n] + a[n] \pmod{2^{32}}

where f[n] is the total frequency word and a[n] is the tracking phase applied at sample n (zero elsewhere). Every
term is taken as it stands after all loads whose pulse comes in or before the cycle of the input strobe of sample
n. A sample whose strobe coincides with ``seq_derot_start`` is sample 0 of the new packet.

The output is

.. math::

   y[n] = x[n] \cdot e^{-j 2 \pi \phi[n] / 2^{32}}

computed with the phase rounded to 16 bits, rounded to the nearest integer and saturated to 16 bits per part. The
index counter is 20 bits wide and wraps.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 32 10 58

   * - Port
     - Dir
     - Function
   * - ``ing_derot_sample_valid``, ``ing_derot_sample``
     - in
     - DC-free input sample, at most one strobe in any 8 cycles
   * - ``seq_derot_start``, ``seq_derot_pkt``
     - in
     - Restart the index, phase, fine and tracking terms for a packet
   * - ``seq_derot_coarse_load``, ``det_derot_coarse_freq``
     - in
     - Coarse term
   * - ``ft_derot_fine_valid``, ``ft_derot_fine_freq``
     - in
     - Fine term
   * - ``pilot_derot_track_*``
     - in
     - Tracking update (packet, frequency, phase)
   * - ``fft_derot_window_valid``, ``fft_derot_window_start``
     - in
     - Index of the next data window that has not started
   * - ``derot_x_sample_valid``, ``derot_x_sample``
     - out
     - Derotated sample with its index, 25 cycles after the input strobe
   * - ``derot_x_freq``
     - out
     - Total frequency word of the most recent sample

Verification
------------

``make test-derot`` drives 4,000 samples with strobe gaps of 8 to 12 cycles through a schedule of restarts,
coarse and fine loads and tracking updates, and compares every output with a double-precision model of the rules
above. Coarse and fine loads are placed one cycle before, in the cycle of and one cycle after a strobe to pin the
application point. The schedule includes a tracking update for another packet (ignored), an update that waits for
its window, a restart one cycle after a strobe and a restart in the cycle of a strobe. Inputs reach full scale and
the CORDIC output saturates on some samples.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Result (``make test-derot``)
     - Value
   * - Latency, input strobe to output strobe
     - 25 cycles, constant
   * - Largest output error against the model
     - 3 LSB per part (tolerance 3 LSB)
   * - Frequency word against the model
     - exact for every sample
   * - Tracking updates applied
     - 4 of 4 expected

The checker (``mgo_derot_chk``) asserts the input rate, one output per input in order, consecutive indices,
and that a tracking update is applied only inside a scheduled window and only once.
