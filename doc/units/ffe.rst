FFE
===

The feed-forward equalizer (``dfy_ffe``) is a 16-tap FIR filter on the front end's X samples. It removes the
precursor ISI and the channel dispersion that the DFE cannot reach and hands a 14-bit Z sample to the DFE
and slicer. Its main tap is anchored: it always holds ``cfg.ffe.main_value`` at position
``cfg.ffe.main_pos``, so the FFE cannot shift or scale the cursor and fight the timing loop or the AGC. All
other taps adapt by delayed LMS.

The filter is a direct-form delay line of valid samples with one registered 10 x 16 multiplier per tap and a
two-stage adder tree, so a sample reaches the output four clocks later (``LAT_FFE_PIPE``). Each multiplier
reads two registers and writes one, and no add shares its cycle.

The update is sign-data LMS: every tap moves by the scaled error times the sign of its own regressor
sample. That keeps 15 full multipliers out of the update path (about 10,000 cells) and costs almost nothing
in performance, because the error still carries its full magnitude. On a test channel with a cursor of
0.89, a first postcursor of 0.40 and a first precursor of -0.11 the adapted FFE reached 33.1 dB of slicer
SNR, against 33.3 dB for the Wiener solution with the same anchored main tap. In training the error is a blind one, the slicer error of
the outer decisions only.

The unit has three modules. ``dfy_ffe_filter`` is the datapath. ``dfy_ffe_adapt`` holds the sign line, the
error selection and step, the coefficient accumulators with leakage, force, restart and the main-tap
anchor, and the snapshot shadow with its readback. ``dfy_ffe`` connects them to the interfaces. The step
scaler ``dfy_loop_step`` is shared with the front end, and the force clamp ``dfy_force_clamp`` with every
loop that has a force.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 14 22 64

   * - Port
     - Type
     - Use
   * - ``clk``
     - input
     - symbol clock
   * - ``rst_n``
     - input
     - synchronous reset, active low (the DSP reset, so a soft reset clears the unit too)
   * - ``sample``
     - ``dfy_sample_if.ffe``
     - ``valid`` and ``data`` (X, signed 10 bits) from the front end
   * - ``eq``
     - ``dfy_eq_if.src``
     - ``valid`` and ``data`` (Z, signed 14 bits) to the DFE, registered
   * - ``err``
     - ``dfy_err_if.sink``
     - ``valid``, ``decision`` and ``error`` from the slicer
   * - ``loop``
     - ``dfy_loop_if.unit``
     - mode, shift, restart, freeze, force, ``snap_req`` and ``read_index`` in; ``read_data`` and
       ``sat_event`` out, registered
   * - ``cfg``
     - ``dfy_cfg_if.ffe_unit``
     - ``ffe.main_pos``, ``ffe.main_value``, ``ffe.leak_shift``, ``ffe.leak_interval``

The parameter ``TAPS`` (default ``FFE_TAPS`` = 16) sets the number of taps. It must be at least 2. With
``main_pos`` of TAPS or more no tap is anchored, which only makes sense in the reduced layout build.

Notation
--------

Cycle c is the clock period after edge c, and a value "in cycle c" is the value of a signal during that
period. floor is rounding toward minus infinity. sat_14 clamps to [-8192, 8191] and sat_24 to
[-2^23, 2^23 - 1].

Coefficients are 24-bit signed accumulators acc_k, k = 0 to TAPS-1. The coefficient used by the filter is
c_k = floor(acc_k / 256), a Q1.14 number (16384 = 1.0). The coefficient window word is acc_k itself,
sign-extended to 32 bits.

Filter
------

The delay line advances only on valid samples. Let x_k(c) be the k-th most recent sample with
``sample.valid`` high among the cycles before c (x_0 is the newest), with 0 for the places not yet filled
since reset. The output in cycle t+4 is

.. math::

   y(t+4) = \mathrm{sat}_{14}\Big(\Big\lfloor \frac{1}{4096} \sum_{k=0}^{TAPS-1} c_k(t+1)\, x_k(t+1) \Big\rfloor\Big)

and ``eq.valid`` in cycle t+4 is ``sample.valid`` in cycle t. So when the sample of cycle t is valid, the
output four clocks later has it as its tap-0 sample. When it is not valid, the line does not move and the
output repeats the previous sum (with the coefficients of cycle t+1) and has ``valid`` low. The cursor of the
symbol decided from that output is x_p, the sample p valid samples older, so the total latency from the FFE
input is ``LAT_FFE_PIPE`` + p valid samples.

The products (26 bits), the sums of four products (28 bits, registered) and the total (31 bits) are exact;
only the scaled total is saturated. With unit main tap and every other tap at 0, y = 4 x_p.

Main tap
--------

At every edge, reset included, acc_p takes ``main_value`` x 256, with p = ``main_pos`` in the cycle before
the edge. No update, leakage, force or restart changes it, and a force to index p is ignored. The snapshot
and the readback therefore show the anchored value. When ``main_pos`` moves, the old position keeps the
anchored value as an ordinary tap and adapts from there, so software should restart the loop after it
changes the position.

Adaptation
----------

Error and step
~~~~~~~~~~~~~~

In cycle c the unit selects the error e(c) and registers a step for cycle c+1:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - ``loop.mode`` in cycle c
     - e(c)
   * - TRAIN
     - ``err.error`` when ``err.decision`` is ``SYM_POS`` or ``SYM_NEG``, otherwise 0
   * - TRACK, TRACK_FD
     - ``err.error``
   * - HOLD
     - no step

The training error is a reduced-constellation error on the outer points: for a decision of +/-1 the slicer
error is z - L sign(z), the reduced-constellation error with radius L, and the samples that slice to 0 are
skipped. Those are the decisions most often wrong in a closed eye, and they carry no information about the
gain. The loop still counts them as update cycles with a zero step, which matters only for the leak timer.

With s = ``loop.shift`` in cycle c (0 to 31),

.. math::

   \Delta(c+1) = \mathrm{sgn}(e(c)) \Big\lfloor \frac{|e(c)|\cdot 2^{13} + 2^{s-1}}{2^{s}} \Big\rfloor
   \quad (s \ge 1), \qquad \Delta(c+1) = e(c)\cdot 2^{13} \quad (s = 0)

which is e 2^(13-s) rounded to the nearest integer with a tie rounded away from zero (Δ_13 in the notation
of the front end document). The step flag is V(c+1) = ``err.valid`` and q(c) and not ``freeze`` and not
``restart``, with the mode not HOLD, all in cycle c. q(c) is ``sample.valid`` of cycle c-6, the sample whose
output the error belongs to. An error from a sample that was not valid never arrives from a correct DFE, and
the checker asserts that. Reset clears Δ and V.

An accumulator LSB is 2^-22 of a coefficient, so Δ is e / 512 x 2^-s in coefficient units: an error of one
slicer level (512) moves a tap by 2^-s.

Regressor signs
~~~~~~~~~~~~~~~

The sign of every input sample, sgn(x) = +1, -1 or 0, goes through ``LAT_FFE_PIPE`` + ``LAT_DFE`` = 6
registers together with its valid bit and is then shifted into a TAPS-entry sign line when that delayed
valid is high. In cycle c+1, entry k of the line holds σ_k, the sign of x_k of the output whose error was on
the bus in cycle c. So the regressor of each tap is exactly the sample that multiplied it, also across
bubbles.

Update, leakage, restart and force
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In cycle c the taps adapt when A(c) = V(c) and the mode is not HOLD and ``freeze`` is low, all in cycle c.
A freeze or a HOLD therefore stops the update that is already in the step register.

The leak timer is a 16-bit counter N. In cycle c, tick = A(c) and N(c) + 1 >= ``leak_interval`` of cycle c-1.
N becomes 0 after a restart or a tick, N + 1 after any other update cycle, and holds otherwise. A leak happens
on a tick when ``leak_shift`` l of cycle c-1 is not 0, so one leak every max(``leak_interval``, 1) update
cycles. We register the shift and compare the interval with the next count a clock ahead to keep the update
path starting at flops, so a new ``FFE_LEAK`` written in cycle A takes effect from A + 2.

For every tap k other than the main tap, the edge at the end of cycle c loads the first that applies of:

1. reset: 0;
2. ``loop.restart``: 0;
3. ``force_valid`` and ``force_index`` = k: sat_24 of ``force_data`` read as a signed 32-bit number;
4. A(c): sat_24(acc_k - σ_k Δ - leak_k), with leak_k = floor(acc_k / 2^l) on a leak and 0 otherwise;
5. otherwise acc_k holds.

The update and the leak act in the same edge, both from acc_k of cycle c. A force to an index of TAPS or
more, or to the main tap, does nothing and raises no event. ``sat_event`` in cycle c+1 is high when any tap
saturated in step 3 or 4. So a force word outside the range counts exactly like a clamped update, and
several clamped taps in one clock give one event. The leak pulls every tap toward zero by the fraction
2^-l, and because the shift rounds down a negative tap reaches exactly 0 while a positive one stops below
2^l.

The update in natural units is c_k <- c_k - 2^-s (e / 512) sgn(x_k), with c_k as a real number. An update
at the end of cycle c+1 (from the error in cycle c) reaches the multipliers in cycle c+2, the output in cycle
c+5 and the error bus in cycle c+7, so the loop delay is 7 clocks.

Snapshot and readback
~~~~~~~~~~~~~~~~~~~~~

When ``snap_req`` is high in cycle c, every shadow entry takes acc_k of cycle c. A force or an update at the
same edge is therefore not in the snapshot. ``read_data`` in cycle c+1 is the shadow entry ``read_index``
of cycle c, sign-extended, or 0 for an index of TAPS or more. Reset clears the shadow, and a restart leaves
it alone.

Loop delay and step range
-------------------------

For tap k the loop gain per update is 2^-s x 4 E|x_k| / 512 = 2^-s E|x| / 128, about 0.67 x 2^-s for a PAM3
input whose cursor is at the AGC's 128. The 15 adaptive taps add up to a total of about 10 x 2^-s for a white
input, less where the input is correlated. A delayed loop of delay 7 needs a total gain below about 0.24,
so the FFE is stable for s >= 6 at the largest AGC gain that brings the input to its level. The AGC sets the
input level, so the FFE's step does not depend on the channel loss.

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Schedule
     - Gear 0
     - Gear 1
     - Gear 2
     - Gear 3
   * - ``SCHED_FFE``
     - s = 8, 128 x 16
     - s = 9, 256 x 16
     - s = 9, 256 x 16
     - s = 9, final

At s = 8 a tap's time constant is about 400 symbols. The final s = 9 has a total gain of about 0.02, a
factor of 12 below the stability limit, and its step noise adds about 1 % to the slicer error (0.04 dB).

The final gear is this fast because of the way the FFE postcursor taps and the DFE taps share the ISI. A
change of postcursor tap k that the DFE taps compensate changes the slicer input only by the noise and the
residual ISI in x_k, so the gradient along that direction is smaller than along the others by about the
SNR, 25 to 35 dB. The optimum does use that direction. On the master's ``len15_con4`` the least-squares fit
of the same structure puts the first two postcursor taps at -0.35 and -0.18 and the first two DFE taps at
-137 and -94 Z, and without the postcursor taps the fit loses 11 dB. The equalizer leaves the training
windows with small postcursor taps. With the earlier final shifts of 13 for the FFE and 12 for the DFE the
taps then moved along that direction by about 0.014 and 7 Z per 1e5 symbols, and use case 1 ended up to
5.6 dB below the optimum. At 9 and 8 they move 16 times faster and the gap is 0.6 to 3.2 dB.

Checkers
--------

``dfy_ffe_chk`` is bound to ``dfy_ffe``. It asserts:

* ``eq.valid`` is ``sample.valid`` of four cycles earlier, and ``eq.data`` equals the output of a reference
  delay line of valid samples with the coefficients of the multiplier cycle (``LAT_FFE_PIPE``);
* the main tap holds ``main_value`` x 256 at every edge;
* a restart clears every other tap, a force loads the saturated word and wins over the update, an update
  equals the saturated sum of the tap, its increment and its leak and never wraps, and a tap without any of
  these holds;
* ``sat_event`` is high exactly in the cycle after a clock in which a force or an update of some tap had
  to be clamped;
* freeze stops the update, and an update has a valid error behind it;
* every valid error belongs to a valid sample of six cycles earlier;
* the snapshot copies the live taps and otherwise holds, and ``read_data`` is the shadow entry of the
  previous cycle's index, or 0 out of range.

Size
----

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Part
     - Flip-flops
     - Cells (IHP SG13G2, slow corner)
   * - Filter (16 registered multipliers, adder tree)
     - 706
     - 19,116
   * - Adaptation, shadow and readback
     - 888
     - 12,391
   * - FFE
     - 1,594
     - 31,507

The figures come from Yosys with the slow-corner library, before placement. A tap of the filter (its
multiplier, product register and share of the tree) is about 1,200 cells. A tap of the adaptation (the
24-bit accumulator with its add, leak shifter, saturation and force, and the shadow entry) is about 750.
The reduced layout build with 8 taps is about half the size.

Verification
------------

The FFE has no testbench of its own in the repository. During design it ran against a cycle-level
behavioural model of this document for 1.5e5 clocks of random traffic per seed (random valid gaps, modes,
shifts including 0 and 31, leak settings, freeze, force to every index including the main tap and
out-of-range ones, restart, snapshot, readback, main-tap moves and resets in mid-run) with the checker
bound, and then converged on an ISI channel with a slicer model in the loop. The top-level tests cover it in
the full chain.
