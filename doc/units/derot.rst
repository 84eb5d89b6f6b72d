Derotator
=========

The derotator (``mgo_derot``) removes the carrier offset from the DC-free sample stream and numbers the samples
of the packet. It takes the 17-bit DC-free sample and delivers the rotated sample in 16 bits per part, at the
input scale or, for a loud packet, at half of it, so that a full-scale input, rotated (a magnitude of up to
46,341 LSB), fits the 16-bit FFT buffers without clipping. It keeps a 32-bit phase accumulator that advances by the total frequency word at every sample and rotates each sample by minus the
accumulated phase in a pipelined CORDIC (``mgo_derot_cordic``, 16 iterations, two iterations per register
stage). Every input sample gives exactly one output sample, in order, a fixed 25
cycles after its input strobe. Samples still in the pipeline when ``seq_derot_start`` arrives belong to the
previous packet and are dropped, so the first output after a start carries index 0.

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
     - ``seq_derot_coarse_load`` with ``seq_derot_coarse_freq``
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

   y[n] = 2^{-h}\, x[n] \cdot e^{-j 2 \pi \phi[n] / 2^{32}}

computed with the phase rounded to 16 bits, rounded to the nearest integer and saturated to 16 bits per part. The
scale h is 1 while ``ft_derot_half_scale`` is high and 0 otherwise, taken in the cycle before the output strobe.
Fine timing raises it at its scale point, between the output strobes of the 16th and the 17th sample of a loud
packet, and clears it at the next start, so every sample from the 17th on has the packet's scale (see the Fine
timing document, section Correlator). At the input scale an output part reaches the rail only when \|x\| is
above about 32,764. That happens on the first 16 samples of a loud packet, which serve only for fine timing's
scale, and on a quiet packet only after a level rise (Interface specification, section Configuration rules). At half scale it does so only when \|x\| exceeds about 65,532, which
a 16-bit input gives only with a DC estimate beyond the range given in the same section. The index counter is
20 bits wide and wraps.

The rotation angle is θ = −⌊φ/2\ :sup:`16` + 1/2⌋, kept to 16 bits, in turns times 2\ :sup:`16`. The CORDIC works on 25-bit x and y (the 17-bit part times 2\ :sup:`6`) and a 22-bit angle
z = θ·2\ :sup:`6`. When the two top bits of θ are 01 it starts from x = −y, y = x and z − 2\ :sup:`20`, when they
are 10 from x = y, y = −x and z + 2\ :sup:`20`, and otherwise from the sample unchanged. Each of the 16 steps
k = 0 to 15 turns by ±atan 2\ :sup:`−k`, with the shifts rounding towards minus infinity: for z ≥ 0,
x ← x − (y >> k), y ← y + (x >> k) and z ← z − a\ :sub:`k`, and otherwise the opposite signs. a\ :sub:`k` is
atan 2\ :sup:`−k`/(2π)·2\ :sup:`22` rounded to the nearest integer. Each final part v is multiplied by
159,188 = 2\ :sup:`17` + 2\ :sup:`15` − 2\ :sup:`12` − 2\ :sup:`9` − 2\ :sup:`6` + 2\ :sup:`4` + 2\ :sup:`2`, which is
2\ :sup:`18`/K rounded to the nearest integer for the gain K of 16 steps. The CORDIC delivers
w = ⌊159,188·v/2\ :sup:`23`⌋ in 19 bits, and the output part is ⌊(w + 1)/2⌋ at the input scale and ⌊(w + 2)/4⌋ at
half scale, saturated to −32,768 to 32,767. These equal ⌊(159,188·v + 2\ :sup:`23`)/2\ :sup:`24`⌋ and
⌊(159,188·v + 2\ :sup:`24`)/2\ :sup:`25`⌋, so each part is rounded once. The 25 bits of x and y cover the largest
input magnitude of 92,680 times the gain of 1.65 without a wrap.

Each input sample is held once, from its strobe until the CORDIC takes it 6 cycles later, while its phase passes
through four stages (sum of coarse and fine, tracking, step, accumulation) and is rounded on the way into the
CORDIC. The CORDIC takes 11 cycles (the quarter-turn pre-rotation, eight stages of two steps, the gain and the
drop to 19 bits), and its result waits in the CORDIC output register for 7 cycles. The output register then
takes it, rounded to the packet's scale. At one strobe every 8 cycles this happens no later than the edge in
which the next result is written. The index is not carried along. Samples
leave in order and only samples from before a start are dropped, so the index is counted at the output from 0
after every start.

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
     - DC-free input sample (``cplx17_t``), at most one strobe in any 8 cycles
   * - ``seq_derot_start``, ``seq_derot_pkt``
     - in
     - Restart the index, phase, fine and tracking terms for a packet
   * - ``seq_derot_coarse_load``, ``seq_derot_coarse_freq``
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
   * - ``ft_derot_half_scale``
     - in
     - The packet is delivered at half the input scale
   * - ``derot_x_sample_valid``, ``derot_x_sample``
     - out
     - Derotated sample at the packet's scale with its index, 25 cycles after the input strobe
   * - ``derot_x_freq``
     - out
     - Total frequency word of the most recent sample

Verification
------------

``make test-derot`` drives 4,000 samples with strobe gaps of 8 to 12 cycles through a schedule of restarts,
coarse and fine loads and tracking updates, and compares every output with a double-precision model of the rules
above. Coarse and fine loads are placed one cycle before, in the cycle of and one cycle after a strobe to pin the
application point. The schedule includes a tracking update for another packet (ignored), an update that waits for
its window, a restart one cycle after a strobe and a restart in the cycle of a strobe. Inputs cover the 17-bit
range. The scale changes between packets and, as fine timing changes it, between two strobes within a packet.
Samples beyond the rail of their scale saturate, and samples of a magnitude just inside it do not.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Result (``make test-derot``)
     - Value
   * - Latency, input strobe to output strobe
     - 25 cycles, constant
   * - Largest output error against the model
     - 3 LSB per part at either scale (tolerance 3 LSB)
   * - Frequency word against the model
     - exact for every sample
   * - Tracking updates applied
     - 4 of 4 expected

The checker (``mgo_derot_chk``) asserts the input rate, one output per input in order, consecutive indices,
that the CORDIC result of a sample of the current packet leaves before the next one arrives, that an output part
reaches 32,767 or −32,768 only for an input with \|re\| + \|im\| of at least 32,762 at the input scale or 65,528
at half scale, and that a tracking update is applied only inside a scheduled window and only once.
