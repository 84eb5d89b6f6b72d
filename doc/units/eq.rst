Equalizer
=========

The equalizer (``mgo_eq``) takes every transformed data symbol of a packet, measures its pilots for the pilot
tracking unit, and then corrects every data tone with the packet's channel estimate, the MMSE gain, the common
phase and phase slope returned by pilot tracking, and the exponent difference between the data symbol and the
long training symbol. One front end (FFT readout, estimate store read, tone table read and the product
Y·conj(H)) serves both passes. Tones leave one per cycle toward the egress while credits allow.

The unit is built from these modules:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Function
   * - ``mgo_eq``
     - Descriptor control, issue, front end, pilot output, credits and the output hold register
   * - ``mgo_eq_scale``
     - Product with the MMSE gain mantissa, exponent shift, rounding and saturation (three stages)
   * - ``mgo_cmul``
     - Y·conj(H) at full precision (33 bits)
   * - ``mgo_cordic``
     - Phase correction, 16 iterations, 20-bit data and 18-bit angle

Operation
---------

The equalizer handles one descriptor of kind ``SymData`` at a time, for packet p and symbol number m. It first
compares m with the sequencer's limit for p. If ``seq_eq_limit_final[p]`` is set and m ≥ ``seq_eq_limit[p]``, the
descriptor is popped with no output. If m ≥ ``seq_eq_limit[p]`` and the limit is not final, the equalizer waits and
re-evaluates the limit every cycle. It issues nothing while it waits.

Otherwise the pilot pass reads the pilots ``cfg_eq_pilots[0]`` to ``cfg_eq_pilots[P−1]`` in list order, one per
cycle, with P = ``cfg_eq_num_pilots`` (values above 128 are taken as 128). Each pilot leaves on ``eq_pilot_valid``
with its value c, its tone index, the pass number (0, or 1 for every repeated pass), the symbol, the packet and
``eq_pilot_last`` on the last pilot. The equalizer then waits for ``pilot_eq_result_valid``. If
``pilot_eq_again`` is set, the pass is repeated with ``eq_pilot_pass`` = 1, otherwise θ0 and θ1 are latched. With
P = 0 the pilot pass is skipped and θ0 = θ1 = 0.

The data pass then scans every bin in ascending frequency order (bins N/2 to N−1, then 0 to N/2−1), one bin per
cycle. The tone table is read for each scanned bin, and only bins of type ``ToneData`` go on to the FFT and store
reads and leave as tones. Because nulls, pilots and reserved bins are scanned too, the rotation angle follows the
tone index exactly. A scanned bin needs a credit (see below), which is returned one cycle later if the bin is not a
data tone.

The output stage holds each tone until the next tone or the end of the pass arrives, so the last data tone of the
symbol carries ``last_tone`` without a search of the table. After the last tone has been pushed the equalizer
pulses ``eq_seq_symbol_done`` together with ``eq_fft_sym_ready``, one cycle after the push.

Tone fields
-----------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``value``
     - Z as signed Q3.12 (1.0 = 4096), rounded and saturated
   * - ``reliability``
     - Passed from the estimate store
   * - ``bin``
     - FFT bin k
   * - ``first_tone``, ``last_tone``
     - First and last data tone of the symbol. ``last_tone`` is set only when the whole pass was issued
   * - ``header``
     - m < ``cfg_eq_header_symbols``
   * - ``first_symbol``
     - m = 0
   * - ``pkt``
     - p

Algorithm
---------

With Y the stored data transform (exponent e_data), h = conj(H) the stored estimate word and the gain coded as
g = gain_mant·2^−(gain_exp + 11), the equalizer computes, for tone index k,

.. math::

   Z = Y \cdot h \cdot g \cdot e^{-j 2\pi \phi_k} \cdot 2^{e_{data} - e_{LTS}}, \qquad
   \phi_k = (\theta_0 + \theta_1 k) \bmod 2^{32} \; / \; 2^{32}

and outputs Z·4096 rounded and saturated to 16 bits per component. The exponent e counts halving stages, so a
data symbol with a larger exponent than the training symbol comes out larger. e_LTS is latched per packet slot at
``ce_eq_lts_valid``.

The product P = Y·h is exact in 33 bits. The scale stage forms P·gain_mant exactly and shifts it by
s = 15 + gain_exp − (e_data − e_LTS) to the rotator format of 20 bits with 14 fraction bits (range ±32), rounding
half up and saturating. The rotator turns the value by −φ_k, and the result is rounded to Q3.12 and saturated.
Note that a component beyond ±32 is clipped before the rotation, so for \|Z\| above 32 the output can differ from
the ideal saturated value. Normal operation stays far below that, because \|Z\| is close to the constellation
magnitude.

The angle is accumulated, not multiplied. At the start of the data pass the accumulator is loaded with
−θ0 + θ1·N/2 (a shift) plus half an LSB of the 18-bit angle, and θ1 is subtracted for every scanned bin, in
32-bit modular arithmetic. The top 18 bits drive the rotator.

The pilot value is c = Y·h·conj(P), with P the tone table's pilot value (+1, +j, −1 or −j, an exact swap and
negation of the 33-bit product), shifted right by 15 with rounding half up and saturated to 16 bits.

Credits and pending tones
-------------------------

The equalizer starts with ``EgressToneDepth`` credits, spends one for every scanned bin of a data pass, gets it
back one cycle later for a bin that is not a data tone, and gets one back for every ``egr_eq_credit`` pulse. A data
tone is issued when its FFT read is made. ``eq_egr_pending[p]`` is registered and is high from the cycle after a
tone of p is issued up to and including the cycle in which it is pushed.

The credit loop (issue, pipeline, egress FIFO, output register, credit) takes about 31 cycles. With
``EgressToneDepth`` = 16 the data pass therefore runs at about one bin every two cycles. One tone per cycle needs
``EgressToneDepth`` ≥ 32.

Abort and the header limit
--------------------------

``seq_eq_abort`` for packet p marks p as aborted from the next cycle on. No tone of p is issued from then on, the
tones already issued drain to the egress, and the descriptor is popped without ``eq_seq_symbol_done``. A pass that
was cut short carries no ``last_tone``. A pilot pass in progress completes and its result is awaited, so the pilot
unit always sees a complete pass, and the data pass is then skipped. Later descriptors of p are popped with no
output. The mark is cleared by the next ``ce_eq_lts_valid`` for p, which belongs to the next packet with that
number.

Soft reset
----------

The equalizer is on the core reset, the egress on the block reset. After a soft reset the equalizer starts again
with ``EgressToneDepth`` credits, while the egress FIFO can still hold tones from before the soft reset if the
output is stalled. Until those tones have left, the credits overstate the free FIFO space, and a new packet that
reaches its data pass in that time can overflow the FIFO. This case is open. It needs the free FIFO space at the
end of the soft reset to reach the equalizer's credit counter.

Latency
-------

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Step
     - Cycles
   * - Pilot pass, first pilot issued to its ``eq_pilot_valid``
     - 9
   * - Pilot pass with P pilots, start to last ``eq_pilot_valid``
     - P + 9
   * - Data bin scanned to its tone on ``eq_egr_valid``
     - 31 when the next data tone follows at once, because each tone waits for the next one
   * - Last tone pushed to ``eq_fft_sym_ready``
     - 1
   * - Descriptor presented to pop, N = 1024, one pilot pass of 100 pilots, ``EgressToneDepth`` = 16
     - 1,991 (``make test-eq``, run ``eq_n1024``)

Unit test
---------

``make test-eq`` runs ``dv/unit/eq`` at N = 128 (``eq_n128``) and N = 1024 (``eq_n1024``). The testbench models
the FFT readout, the estimate store, the tone table, the pilot unit, the sequencer and the egress credits. It
checks every tone against a double-precision model of the equation above, within 1 LSB plus 10^−4 of the
magnitude, and every pilot value exactly against an integer model. It covers these cases:

* e_LTS = 8 with e_data = 9, and e_LTS = 9 with e_data = 8, and exponents from 4 to 10 against e_LTS = 6 and 7
* deep fades with small gain exponents and outliers that saturate the output
* single and repeated pilot passes, and symbols with no pilots, with output ready 40% to 100% of the cycles
* a symbol held by a header limit for 2,000 cycles, then a final limit that drops the last descriptor
* an abort in the data pass, an abort in the pilot pass and an abort while the header limit holds a descriptor
* the pending flags, the credits (no egress overflow, all credits back at the end) and the checker assertions
* the equalizer clock behind ``mgo_clock_gate`` with the receiver's enable terms, so a missing busy term stalls
  the test

.. list-table:: Measured with ``make test-eq``
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - ``eq_n128``
     - ``eq_n1024``
   * - Tones checked
     - 1,741
     - 14,734
   * - Pilot values checked
     - 300
     - 2,500
   * - Largest error, any magnitude
     - 1.35 LSB
     - 2.34 LSB
   * - Largest error, magnitude below 2.0
     - 0.86 LSB
     - 0.90 LSB
