Front end
=========

The front end (``dfy_frontend``) turns the raw ADC sample into the 10-bit X sample that the FFE and the
timing detector use. It registers the ADC code, removes the ADC offset, subtracts the echo estimate and the
training-mode wander correction, and scales the result with a digital AGC. On the way it flags ADC clipping,
hands the echo residual to the echo canceller and marks the repeated sample of a master forward slip invalid.

Three small adaptation loops live here. The offset loop integrates the offset-corrected sample, so it
settles at the mean of the raw ADC code. The baseline-wander loop removes the low-frequency part of the
coupling high-pass that neither the echo canceller nor the FFE can reach. It has two corrections: in
training the echo residual drives a correction that is subtracted together with the echo estimate, and in
tracking the slicer error drives a correction that the DFE subtracts in its slicer-input sum. The AGC has a
blind level mode for acquisition and a decision-directed mode for tracking. All three are delayed LMS with a
power-of-two step and saturating accumulators.

The unit has six modules. ``dfy_frontend`` holds the five pipeline stages, the clip flag and the bubble.
``dfy_fe_offset``, ``dfy_fe_wander`` and ``dfy_fe_agc`` are the three loops. They share
``dfy_fe_accum``, a saturating accumulator with restart, force and update, and ``dfy_loop_step``, the
power-of-two step scaler that the FFE uses as well. The accumulator clamps its force word in
``dfy_force_clamp``, the clamp that every loop with a force shares.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 16 24 60

   * - Port
     - Type
     - Use
   * - ``clk``
     - input
     - symbol clock
   * - ``rst_n``
     - input
     - synchronous reset, active low (the DSP reset, so a soft reset clears the unit too)
   * - ``adc_data``
     - input, 10 bits
     - two's complement ADC code, one per clock
   * - ``echo``
     - ``dfy_echo_if.fe``
     - ``estimate`` in (SAMPLE), ``residual`` out (SAMPLE, registered)
   * - ``sample``
     - ``dfy_sample_if.fe``
     - ``valid`` and ``data`` (X) out, ``bw_slicer`` (Z) out, all registered
   * - ``err``
     - ``dfy_err_if.sink``
     - ``valid``, ``decision`` and ``error`` for the tracking modes of the AGC and wander loops
   * - ``agc_loop``, ``bw_loop``, ``ofs_loop``
     - ``dfy_loop_if.unit``
     - mode, shift, restart, freeze, force and ``read_index`` in; ``read_data`` and ``sat_event`` out,
       registered. ``snap_req`` is not used
   * - ``timing``
     - ``dfy_timing_if.fe``
     - ``slip_fwd`` makes the bubble. ``slip_bwd`` and ``role_master`` are not used
   * - ``cfg``
     - ``dfy_cfg_if.fe_unit``
     - ``fe.agc_target``, ``fe.agc_gain_init``, ``fe.agc_force_en``, ``fe.agc_force_gain``,
       ``dfe.slicer_level`` and ``ec.tail_k1`` in; ``adc_clip`` out, registered

Notation
--------

Cycle c is the clock period after edge c, and a value "in cycle c" is the value of a signal during that
period. A register loaded at the edge that ends cycle c shows the new value in cycle c+1. sat_N(v) clamps v
to the signed N-bit range, so sat_14 clamps to [-8192, 8191] and sat_10 to [-512, 511]. floor is rounding
toward minus infinity, which is what an arithmetic right shift does.

Every loop scales its error with the same power-of-two step. With loop shift s (``loop.shift`` in the cycle
in which the step is formed, 0 to 31) and a pre-scale K fixed per loop,

.. math::

   \Delta_K(v, s) = v \cdot 2^{K} \quad (s = 0), \qquad
   \Delta_K(v, s) = \mathrm{sgn}(v) \Big\lfloor \frac{|v| \cdot 2^{K} + 2^{s-1}}{2^{s}} \Big\rfloor \quad (s \ge 1)

which is v 2^(K-s) rounded to the nearest integer, with a tie rounded away from zero. So Δ_K(-v, s) =
-Δ_K(v, s), and a zero-mean error with a symmetric distribution gives a zero-mean step at every shift. With
K = 10 and s = 13, for example, v = 3 gives 0, v = 4 and -4 give 1 and -1, and v = 12 and -12 give 2 and
-2. The formula holds for every shift. Once 2^s exceeds twice the largest \|v 2^K\| the result is 0.

Pipeline
--------

The sample on ``adc_data`` in cycle m moves through five registers. Each stage reads only registers of the
stage before and the loop states shown.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Cycle
     - Register
     - Value
   * - m+1
     - ADC a, valid v1
     - a = ``adc_data``\ (m) as a signed number. v1 = 0 if ``timing.slip_fwd`` was high in cycle m-2,
       otherwise 1
   * - m+2
     - corrected o, v2
     - o = sat_14(4 a - ofs(m+1)), v2 = v1
   * - m+3
     - residual r, v3
     - r = sat_14(o - est(m+2) - bt(m+2)), v3 = v2. This is ``echo.residual``
   * - m+4
     - product P, v4
     - P = r g(m+3), a 14-bit signed by 14-bit unsigned multiply
   * - m+5
     - X, v5
     - X = sat_10(floor((P + 2048) / 4096)), v5 = v4. These are ``sample.data`` and ``sample.valid``

Here est(c) is ``echo.estimate`` in cycle c, ofs(c) the offset, bt(c) the training wander correction and
g(c) the AGC gain, all defined below. So the estimate of ADC cycle m is used in cycle m+2 (``LAT_FE_ECHO``),
the residual appears in cycle m+3 (``LAT_FE_RESIDUAL``) and the X sample in cycle m+5 (``LAT_FE``). With
unit gain (g = 1024) X = round(r / 4), and r is in quarter ADC LSBs, so X is the corrected ADC code.

The multiply has registered operands (the residual register and the gain accumulator) and a registered
product, and nothing else happens in its cycle. The rounding add and the 10-bit saturation take the next
cycle.

``cfg.adc_clip`` in cycle m+1 is 1 when ``adc_data`` in cycle m was a full-scale code, 511 or -512. It is one
clock per clipped sample and ignores the bubble.

Master bubble and reset
~~~~~~~~~~~~~~~~~~~~~~~

``timing.slip_fwd`` is high in the first cycle t in which ``pi_code`` shows 0 after 127. The ADC sample taken
in cycle t arrives on ``adc_data`` in cycle t + ``LAT_AFE_NOMINAL`` = t+2, and the front end marks exactly
that sample invalid. It still runs through the pipeline, its residual still reaches the echo canceller, and
it leaves the front end in cycle t+7 with ``sample.valid`` low. The offset, wander and AGC training
updates skip it like every invalid sample. The front end does nothing on ``slip_bwd``.

Reset clears every register, so ``sample.valid``, ``cfg.adc_clip`` and the slip history are 0 from the
first reset edge on, and ``adc_data`` and ``slip_fwd`` are ignored while ``rst_n`` is low. The sample on
``adc_data`` in the first cycle after reset is accepted and appears five clocks later. The loop states take
the reset values in the table below.

Loops
-----

Each loop state is a saturating accumulator. At every edge the accumulator takes the first that applies of:

1. reset (``rst_n`` low): the reset value;
2. restart: the restart value;
3. force (``force_valid`` for this state): the force word, saturated to the state's range;
4. update (the loop's update condition): the state plus the step, saturated to the state's range;
5. otherwise it holds.

So a restart wins over a force in the same cycle, and a force wins over the update. ``sat_event`` is high in
cycle c+1 when the force or the update of cycle c had to be saturated, so an out-of-range force word counts
in ``CNT_SAT_FE`` like a clamped update. A restart never saturates, and a force that a restart overrides
raises no event. Freeze and HOLD stop the updates and keep the state, and a force or a restart still acts.

``read_data`` in cycle c+1 shows the live state of cycle c (the value before the edge), sign-extended to 32
bits. The register bank reads ``AGC_GAIN``, ``OFFSET`` and ``BW`` through it with ``read_index`` = 0.

.. list-table::
   :header-rows: 1
   :widths: 20 22 16 14 14 14

   * - State
     - Format
     - Used as
     - Reset
     - Restart
     - Index
   * - offset acc_o
     - 24-bit signed, 10 fraction bits in SAMPLE units
     - ofs = floor(acc_o / 1024)
     - 0
     - 0
     - any
   * - slicer wander acc_s
     - 24-bit signed, 10 fraction bits in Z units
     - ``bw_slicer`` = floor(acc_s / 1024)
     - 0
     - 0
     - bit 0 = 0
   * - training wander acc_t
     - 24-bit signed, 10 fraction bits in SAMPLE units
     - bt = floor(acc_t / 1024)
     - 0
     - 0
     - bit 0 = 1
   * - AGC acc_g
     - 24-bit unsigned, 20 fraction bits (2^20 = gain 1.0)
     - g = floor(acc_g / 1024), 1024 = 1.0
     - ``AGC_GAIN_INIT_DEF`` x 1024
     - ``agc_gain_init`` x 1024
     - any

The ranges are [-2^23, 2^23 - 1] for the signed states and [0, 2^24 - 1] for the AGC. Every loop updates
only on valid samples (v2, v3 or v5 high) or a valid error (``err.valid`` high).

Offset loop
~~~~~~~~~~~

The update condition in cycle c is U_o = (mode != HOLD) and not freeze and v2(c), and the update is

.. math::

   acc_o(c+1) = \mathrm{sat}_{24}\big(acc_o(c) + \Delta_{10}(o(c), s)\big)

so the offset moves by 2^-s times the corrected sample, in SAMPLE units. TRAIN, TRACK and TRACK_FD all do the
same. The corrected sample of cycle c uses ofs(c-1), and an update at the end of cycle c first shows in the
corrected sample of cycle c+2, so the loop delay is 2 clocks. The force word and ``read_data`` are acc_o.

Baseline-wander loop
~~~~~~~~~~~~~~~~~~~~

The two corrections are separate accumulators. Each mode moves one and holds the other, and HOLD holds both:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - ``bw_loop.mode``
     - acc_t (subtracted in the front end)
     - acc_s (``sample.bw_slicer``)
   * - TRAIN
     - sat_24(acc_t + Δ_10(r, s_t)) when v3 and not freeze
     - held
   * - TRACK, TRACK_FD
     - held
     - sat_24(acc_s + Δ_10(``err.error``, s)) when ``err.valid``, not freeze and not outward (below)
   * - HOLD
     - held
     - held

r is the residual register and ``err.error`` the error bus, both in the update cycle. The training shift
s_t is the loop shift with a floor taken from the echo tail section's pole (see `Training wander and the
echo tail section`_). With K1 = ``cfg.ec.tail_k1`` in the cycle before the update cycle,

.. math::

   s_t = \max(s,\ K_1 - 2) \quad (K_1 > 2), \qquad s_t = s \quad (K_1 \le 2)

where 2 is ``EC_TAIL_WANDER_OCTAVES``. K1 is at most 15, so the floor is at most 13. K1 = 0 is the tail
section switched off, so the floor only acts while the tail gain adapts. The floor is kept in a register,
which is 0 out of reset and otherwise follows ``cfg.ec.tail_k1`` one cycle late, to keep the configuration
input off the loop's update path. The tracking mode always uses s. The corrections move by 2^-s_t and
2^-s of their error, in SAMPLE units for bt and Z units for ``bw_slicer``. Restart clears both. A force
loads acc_s when ``force_index`` bit 0 is 0 and acc_t when it is 1, and the other accumulator updates as
usual. ``read_data`` shows acc_s when ``read_index`` bit 0 was 0 and acc_t when it was 1. The register bank
uses index 0, so ``BW`` shows the slicer correction.

The slicer correction has a limit of 3/8 of the slicer level. With L = ``cfg.dfe.slicer_level`` the bound
is A = 384 L in acc_s units (192 Z at the default L = 512), and an update is outward when acc_s >= A and
``err.error`` > 0, or acc_s <= -A and ``err.error`` < 0. Outward updates are skipped, so acc_s passes the bound
by at most one step and then only moves back. Forces are not limited. We need the bound because the loop has
false operating points at a whole level. On a silent line a correction of +L gives a slicer input near -L,
every decision -1 and an error near 0, so the MSE is small, the level is near L and the sequencer qualifies
the link (a master on ``len12_con2`` did this in window 3, after an echo transient had read as a far end).
Below the slicer threshold L/2 the silent line slices to 0 and the error pulls the correction back. The
baseline wander that the loop removes in steady state stays below about 150 Z on every profile.

In training the residual of cycle c depends on bt(c-1), so the loop delay is 2 clocks. In tracking
``bw_slicer`` changes at the edge after the error, the DFE subtracts it from the FFE output that arrives in
that cycle and puts the error on the bus two clocks later, so the loop delay is 3 clocks. Neither the AGC
gain nor the FFE is inside either loop.

The training correction stays where it was when tracking starts. It is then a constant that the slicer
correction absorbs through the AGC and the FFE's DC gain.

AGC loop
~~~~~~~~

The AGC first forms a loop error E in Z units, scales it with the shift s of the same cycle and registers
the step Δ with an update flag W:

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - ``agc_loop.mode`` in cycle c
     - E(c)
     - W(c+1)
   * - TRAIN
     - 4 (abs(X(c)) - T(c)), T = ``cfg.fe.agc_target`` (unsigned)
     - v5(c)
   * - TRACK, TRACK_FD
     - ``err.error`` x d, d = +1 for ``SYM_POS``, -1 for ``SYM_NEG``, 0 otherwise
     - ``err.valid``
   * - HOLD
     - 0
     - 0

Δ(c+1) = Δ_11(E(c), s(c)), and W is also cleared when ``freeze`` or ``restart`` is high in cycle c. In cycle
c+1 the gain updates when W, the mode is not HOLD and freeze is low, all in cycle c+1:

.. math::

   acc_g(c+2) = \min\big(\max\big(acc_g(c+1) - \Delta(c+1), 0\big), 2^{24} - 1\big)

so the gain (1.0 = 1024) moves by -2^-s E / 512. An error of one slicer level changes the gain by 2^-s. In
training the loop settles where the mean of abs(X) equals the target, and in tracking where the outer
slicer input has the size of the slicer level.

``cfg.fe.agc_force_en`` overrides everything, the restart included, and loads acc_g = ``agc_force_gain`` x
1024 at every edge while it is high. The loop continues from that value once it drops. A restart, and the
first cycle after reset, load ``agc_gain_init`` x 1024. Because the block reset clears the register bank at
the same edge as the front end, the reset itself loads the package default, and the first cycle reloads
the programmed value before any sample reaches the multiplier. The force word on ``agc_loop`` is a gain in
the same units as ``AGC_GAIN`` (1024 = 1.0): acc_g takes force_data x 1024, saturated to [0, 2^24 - 1].
A negative word loads a gain of 0 and a word of 16384 or more a gain of 16383, both with ``sat_event``.
``agc_force_gain`` is 14 bits, so its value x 1024 always fits and ``agc_force_en`` never raises an event.
While it is high a force on ``agc_loop`` is dropped, without an event.
``read_data`` shows g (the top 14 bits), zero-extended.

The gain is the top 14 bits of acc_g and feeds the multiplier directly. In training an error from X in
cycle c changes the product two cycles later and the X sample four cycles later (loop delay 4). In tracking
the error reaches the gain two clocks after it is on the bus, the front end output two clocks after that,
the FFE output of its main tap p valid samples and ``LAT_FFE_PIPE`` clocks later and the error bus after
``LAT_DFE``, so the loop delay is 10 + p clocks (13 at the default p = 3).

Loop delays and step ranges
---------------------------

The loop gain is the change of the loop's own error per update, as a fraction of the error. It gives the
stability limit of a delayed loop: a first-order loop with delay D is stable for a gain below 1 (D = 2),
0.618 (D = 3), 0.445 (D = 4) and 0.126 (D = 13). The recommended range keeps the gain well inside it and
keeps the step noise small.

.. list-table::
   :header-rows: 1
   :widths: 20 10 32 18 20

   * - Loop
     - Delay
     - Loop gain per update
     - Stable for
     - Recommended s
   * - Offset
     - 2
     - 2^-s
     - s >= 1
     - 11 to 16
   * - Wander, TRAIN
     - 2
     - 2^-s
     - s >= 1
     - 3 to 6
   * - Wander, TRACK
     - 3
     - 2^-s
     - s >= 1
     - 3 to 6
   * - AGC, TRAIN
     - 4
     - 2^-s T / (128 G), 0.78 x 2^-s at T = 100 and G = 1
     - s >= 1
     - 7 to 12
   * - AGC, TRACK
     - 10 + p
     - 2^-s / G on nonzero decisions, about 0.67 x 2^-s
     - s >= 3 (p = 3)
     - 6 to 12

G is the gain as a real number. The offset loop is limited by its effect on the signal, not by stability.
It subtracts a low-pass copy of the corrected sample and so acts as a high-pass of corner 2^-s f_s / (2 pi)
on everything behind it, the echo included. At s = 11 that is 5.2 kHz, which is why it should only be used
briefly, and the default schedule ends at s = 15 (320 Hz).

Wander and AGC bandwidth against the coupling corner
----------------------------------------------------

A first-order loop of step 2^-s has a corner of about f_L = 2^-s f_s / (2 pi), with f_s = 66.67 MHz, so 1.33
MHz at s = 3, 663 kHz at s = 4 and 166 kHz at s = 6. The coupling high-pass of corner f_c leaves an echo
tail beyond the 80 taps whose spectrum falls off above f_c like a one-pole low-pass. The wander loop is a
high-pass of corner f_L on that tail and leaves the fraction f_c / (f_c + f_L) of its power, a suppression
of 10 log10(1 + f_L / f_c) dB. For example at f_c = 60 kHz the default shift of 4 gives 10.8 dB and a shift of
3 gives 13.6 dB.

We checked this with a short NumPy run: random ternary symbols through a six-tap hybrid pulse and a one-pole
coupling high-pass, the first 82 taps removed, and the training loop with a delay of 2 on what is left.
The tail is shown relative to the total echo power, before and after the loop.

.. list-table::
   :header-rows: 1
   :widths: 16 16 17 17 17 17

   * - Corner f_c
     - Tail alone
     - s = 3
     - s = 4
     - s = 6
     - s = 8
   * - 5 kHz
     - -31.9 dB
     - -54.7 dB
     - -52.1 dB
     - -46.6 dB
     - -41.0 dB
   * - 20 kHz
     - -26.5 dB
     - -43.7 dB
     - -41.2 dB
     - -35.9 dB
     - -31.2 dB
   * - 50 kHz
     - -24.3 dB
     - -37.7 dB
     - -35.3 dB
     - -30.6 dB
     - -26.9 dB
   * - 100 kHz
     - -24.6 dB
     - -35.1 dB
     - -32.8 dB
     - -28.6 dB
     - -26.1 dB
   * - 300 kHz
     - -32.7 dB
     - -38.9 dB
     - -37.1 dB
     - -34.4 dB
     - -33.2 dB

This pulse has a large DC content, so its tail is a worst case. The channel profiles have corners from 4
kHz to 400 kHz, and the worst tails sit between about 50 and 150 kHz. The wander loop therefore needs f_L of
ten to twenty times the corner there, which is s = 3 or 4. The default schedule runs gears of 3, 3, 4 and 4.
The price is noise: the loop passes about 2^-s / (2 - 2^-s) of the white part of its error power into the
correction, 3.2 % at s = 4 (0.14 dB of slicer SNR in tracking).

The AGC must stay far below both the coupling corner and the wander loop, so that it follows the level and
never the wander. Its corner is about 0.7 x 2^-s f_s / (2 pi): 29 kHz at s = 8 and 1.8 kHz at the final
s = 12, forty times below the wander loop at the fastest gear. A level error from wander is second order in
the wander amplitude, because the blind error uses abs(X) and the decision-directed error uses the error times
the decision.

Training wander and the echo tail section
-----------------------------------------

With the echo tail section on, the tail gain g of the echo canceller fits the coupling tail past the 80
taps, and it adapts on the same echo residual r that drives the training wander loop. Its regressor u is a
one-pole low-pass of the symbol at lag 80 with the pole of ``EC_TAIL``, so both loops work on the slow part
of r. If the wander loop is much faster than the tail pole, it removes the slow error of a wrong g before
g's gradient r u can see it. g then moves very slowly and settles away from the applied tail, where small
errors of other shapes (the taps' misadjustment, for example) happen to balance its gradient. At the 4 kHz
corner the default shift of 4 puts the wander corner 165 times above the coupling corner, and the RTL's
taps and tail came out -20.2 dB from the applied echo against -35 dB.

We therefore give the training shift a floor of K1 - 2. Software picks K1 so that 1 - a is within a factor
of two of 2^-K1, so the tail section's corner is about 2^-K1 f_s / (2 pi), and the training wander corner
is then a few times the coupling corner. At the profiles' corners the floor gives:

.. list-table::
   :header-rows: 1
   :widths: 20 12 12 28 28

   * - Coupling corner
     - K1
     - s_t
     - Wander corner (gears 2 and 3)
     - Ratio to the coupling corner
   * - 4 kHz
     - 11
     - 9
     - 20.7 kHz
     - 5.2
   * - 8 kHz
     - 10
     - 8
     - 41 kHz
     - 5.2
   * - 20 kHz
     - 9
     - 7
     - 83 kHz
     - 4.1
   * - 60 kHz
     - 7
     - 5
     - 332 kHz
     - 5.5
   * - 100 kHz
     - 7
     - 5
     - 332 kHz
     - 3.3
   * - 150 to 400 kHz
     - 6 or 5
     - 4 (the gear's own)
     - 663 kHz
     - 1.7 to 4.4

We picked the floor from runs of the model's echo training as ``dfy_model.py echo-model`` runs it (2.07e5
of the model's own transmit symbols, the ``echo_train`` gears, ``EC_TAIL`` from the corner), with the
training shift rule changed by hand for every row but K1 - 2. The figures are the model's ERLE with the
wander correction and the error of taps and tail against the applied echo, as ``echo-taps`` computes it:

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Training shift
     - 4 kHz (K1 = 11)
     - 8 kHz (K1 = 10)
     - 20 kHz (K1 = 9)
   * - gear's own (3, 3, 4, 4)
     - 49.9 dB, -31.8 dB
     - 52.3 dB, -34.2 dB
     - 47.5 dB, -35.3 dB
   * - floor K1 - 4
     - 52.0 dB, -66.0 dB
     - 61.9 dB, -55.4 dB
     - 55.0 dB, -59.9 dB
   * - floor K1 - 2
     - 51.8 dB, -58.1 dB
     - 62.6 dB, -67.6 dB
     - 55.1 dB, -69.3 dB
   * - floor K1
     - 43.5 dB, -36.6 dB
     - 62.2 dB, -68.3 dB
     - 55.1 dB, -70.7 dB
   * - floor K1 + 2
     - 40.0 dB, -31.3 dB
     - 56.0 dB, -52.7 dB
     - 51.5 dB, -51.1 dB
   * - floor K1 + 2, rounding mean removed
     - 52.0 dB, -71.9 dB
     - not run
     - not run
   * - wander loop off
     - 52.0 dB, -69.8 dB
     - not run
     - not run

These runs still rounded halves up. A floor at or above K1 (a wander corner at or below the coupling
corner) then worked only where it stayed at or below 10, as the rows K1 and K1 + 2 show, and the row with
the rounding mean removed shows that the rounding was the cause. A fixed floor of 9 or 10 for every profile
fits g as well, but it leaves a pole that is 20 % off entirely to g. The model's ERLE with the real corner
20 % off is then 47.7 to 59.4 dB, against 51.6 to 61.4 dB with the floor K1 - 2, because the faster wander
loop still follows the mismatch at the high corners. The reference model document lists every profile for
the floor K1 - 2.

The tracking mode keeps the gear's shift, so long same-symbol runs and the coupling tail of the far-end
signal are handled as before. With the tail section off the training loop keeps the gear's shift too, and
then it has to remove the coupling tail alone (see above).

Coupling corners below 1.79 kHz
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Below 1.79 kHz software programs K1 = 13 to 15, so the floor is 11 to 13 and the wander corner 5.2, 2.6
and 1.3 kHz, which is 3.5 to 4.3 times the corners of 1.5 kHz, 600 Hz and 300 Hz. An earlier rule capped
the floor at 10, because the step scaler then rounded halves up. Above s = 10 that added half an error LSB
to every step on average (the mean c of the reference model), so the loop settled with a mean residual of -0.5
SAMPLE, and g tried to cancel that constant through the slow excursions of u. Now that a tie rounds away
from zero, a symmetric error gives a zero-mean step at every shift, and we measured the floor again without
the cap.

The model's echo training on ``len01_con2`` with its coupling corner moved below 1.79 kHz (``dfy_model.py
echo-model --corner-hz``, which moves the line and ``EC_TAIL`` together), seeds 1 to 3, gave the following
ERLE and error of taps and tail against the applied echo. The rounding mean c of the wander loop and the
floor rule were set by hand in each row.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Training shift
     - 1.5 kHz (K1 = 13)
     - 600 Hz (K1 = 14)
     - 300 Hz (K1 = 15)
   * - K1 - 2, halves rounded up (c = 0.5)
     - 38.6 to 49.3 dB, -32.4 to -39.5 dB
     - 42.1 to 46.6 dB, -26.4 to -37.8 dB
     - 46.4 to 48.4 dB, -30.6 to -37.5 dB
   * - min(K1 - 2, 10), ties away from zero (c = 0)
     - 52.0 dB, -73.0 to -75.3 dB
     - 52.0 to 52.1 dB, -67.3 to -71.0 dB
     - 52.0 to 52.1 dB, -56.1 to -75.9 dB
   * - K1 - 2, ties away from zero (c = 0)
     - 52.0 dB, -72.9 to -75.6 dB
     - 52.0 to 52.1 dB, -71.7 to -75.8 dB
     - 52.0 to 52.1 dB, -72.2 to -76.0 dB

The RTL's echo training on the same profile (``make test-top-wander-floor``, the 600 Hz cases run as single
targets of the same rule) gave, as ERLE at the echo subtraction and taps and tail against the applied echo:

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Case
     - min(K1 - 2, 10)
     - K1 - 2
   * - master, 1.5 kHz
     - 47.7 dB, -57.0 dB
     - 47.7 dB, -58.4 dB
   * - slave, 1.5 kHz
     - 45.9 dB, -53.8 dB
     - 45.7 dB, -56.1 dB
   * - master, 600 Hz
     - not run
     - 47.8 dB, -57.2 dB
   * - slave, 600 Hz
     - not run
     - 45.7 dB, -55.4 dB
   * - master, 300 Hz
     - 48.1 dB, -39.0 dB
     - 49.6 dB, -42.5 dB
   * - slave, 300 Hz
     - 46.8 dB, -42.1 dB
     - 47.0 dB, -41.3 dB

Without the cap the model's taps and tail are as good or better at every corner and seed, and the RTL's ERLE
and taps and tail are within 0.3 and 0.8 dB of the capped figures or better. So the floor is K1 - 2 over the
whole range of K1. Up to K1 = 12 the rule is the same as before, so every profile's figures in this section
stand. ``make test`` repeats four of the model runs (``test-model-wander``).

Default gears
-------------

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Schedule
     - Gear 0
     - Gear 1
     - Gear 2
     - Gear 3
   * - ``SCHED_AGC``
     - s = 8, 64 x 16
     - s = 9, 128 x 16
     - s = 10, 256 x 16
     - s = 12, final
   * - ``SCHED_BW``
     - s = 3, 64 x 16
     - s = 3, 128 x 16
     - s = 4, 256 x 16
     - s = 4, final
   * - ``SCHED_OFS``
     - s = 11, 128 x 16
     - s = 12, 256 x 16
     - s = 13, 256 x 16
     - s = 15, final

Checkers
--------

``dfy_frontend_chk`` is bound to ``dfy_frontend`` and ``dfy_fe_accum_chk`` to every ``dfy_fe_accum``. They
assert:

* ``sample.valid`` equals the accepted-sample flag of five cycles earlier, is low for five cycles after
  reset, and is low for the sample of each forward slip;
* ``echo.residual`` and ``sample.data`` equal a reference pipeline that takes the ADC code in cycle m, the
  offset in m+1, the estimate and the training correction in m+2 and the gain in m+3 (``LAT_FE``,
  ``LAT_FE_ECHO`` and ``LAT_FE_RESIDUAL``);
* ``cfg.adc_clip`` follows the full-scale codes one clock later;
* every accumulator takes its restart value, its saturated force word or its saturated update in that
  priority, never wraps, pulses ``sat_event`` exactly when the force or the update saturates and never
  after a restart (the AGC force and reload included), and holds otherwise;
* ``agc_force_en`` holds the gain at ``agc_force_gain``;
* freeze and HOLD keep the offset, the gain and both wander corrections, TRAIN keeps ``bw_slicer`` and TRACK
  keeps the training correction.
* ``bw_slicer`` at or beyond 3/8 of the slicer level (rounded up) does not move further out.

``dfy_fe_wander_chk``, bound to ``dfy_fe_wander`` in the same file, asserts that every training step equals
Δ_10(r, s_t) with s_t computed from ``loop.shift`` and the previous cycle's ``tail_k1``
(``a_bw_train_step``) and that the training correction moves only in TRAIN.

Size
----

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Part
     - Flip-flops
     - Cells (IHP SG13G2, slow corner)
   * - Pipeline, clip flag and the 14 x 14 AGC multiplier
     - 74
     - 1,475
   * - AGC loop
     - 68
     - 882
   * - Baseline-wander loop
     - 74
     - 1,017
   * - Offset loop
     - 49
     - 633
   * - Front end
     - 265
     - 4,007

The figures come from Yosys with the slow-corner library, before placement. Each loop's step scaler (a
five-level barrel shifter with the rounding add) is 240 to 280 cells and each accumulator about 340. The
loops hold the unit's longest paths, from the sequencer's shift through the scaler, the add and the
saturation into an accumulator. The slicer wander accumulator is the worst at 3.4 ns of setup slack at the
slow corner before placement, and the AGC, whose step is registered, has more. The rounding of a tie
away from zero adds a second bias decode from the shift and a multiplexer on the sign of the value to each
scaler. The training shift floor came after the figures in the table as well. With both, ``make synth`` gave
the front end 4,449 cells, and its worst endpoints, the wander accumulators, had 2.27 ns of setup slack at
the slow corner.

In the unit layout the inputs arrive 4.65 ns after the edge at the slow corner, and the floor first sat on
the update path of the training correction, from ``tail_k1`` through the subtraction and the compare with
the shift. We now keep the floor in a register and scale the residual at the floor and at ``loop.shift`` in
parallel, so the compare only picks one of the two steps. The slicer correction has a scaler of its own, so
the loop mode no longer selects the error in front of a shared scaler. The two scalers added about 325 cells
in the layout flow's synthesis of the unit (4,410 against 4,085). The known issues give the timing estimate
of the unit, and ``make synth`` has not been run again since this change.

Verification
------------

The front end has no testbench of its own in the repository. During design it ran against a cycle-level
behavioural model of this document for 2e5 clocks of random traffic per seed (random loop modes, shifts
including 0 and 31, freeze, force with out-of-range words, restart, slips, AGC force and resets in mid-run)
with the checkers bound, and then converged the offset, the blind AGC, the decision-directed AGC and the
slicer wander correction on a PAM3 signal with a unit-gain slicer model. The top-level tests cover it in
the full chain.
