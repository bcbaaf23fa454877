Echo canceller
==============

The echo canceller (``dfy_echo_canceller``) predicts the echo of the local transmitter in every ADC sample
and hands the estimate to the front end, which subtracts it before the AGC. The estimate is an 80-tap FIR
filter on the ternary transmit symbols behind a fixed, programmable bulk delay. Because the symbols are -1, 0
or +1, every tap is an add, a subtract or nothing, and the filter needs no multiplier.

The filter is in transposed form, so the clock never sees more than one add per stage. Each stage keeps the
partial sum of its own tap and every tap behind it for one future sample, and every clock all stages add
their term for the newest symbol and pass the sum one stage toward the output. A coefficient change at tap k
reaches the estimate k clocks later, which is why the adaptation loop delay grows along the filter (see
`Loop delay and step range`_).

All 80 coefficients adapt every clock by delayed LMS. In training the error is the echo residual that the
front end forms while the far end is silent. In tracking it is the slicer error, aligned to the sample that
held the FFE main-tap cursor. The step is a power of two set by the sequencer's gear, a round-robin leakage
pulls the taps toward zero at a programmable rate, and freeze, HOLD and a silent local transmitter stop both.

The unit has three modules. ``dfy_ec_chain`` is the transposed filter with the slip realignment and the
output rounding. ``dfy_ec_coef_bank`` holds the coefficient accumulators with update, leakage, restart, slip
shift and force, and the snapshot shadow with its readback. ``dfy_echo_canceller`` keeps the transmit
symbol history, both regressor windows, the error scaling, the adaptation gate, the leak timer and the slip
delay, and connects everything to the interfaces.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 24 58

   * - Port
     - Type
     - Use
   * - ``clk``
     - input
     - symbol clock
   * - ``rst_n``
     - input
     - synchronous reset, active low (the DSP reset, so a soft reset clears the unit too)
   * - ``tx_symbol``
     - ``sym_t``
     - local transmit symbol, one per clock
   * - ``echo``
     - ``dfy_echo_if.ec``
     - ``estimate`` out (SAMPLE, registered), ``residual`` in (SAMPLE)
   * - ``err``
     - ``dfy_err_if.sink``
     - ``valid`` and ``error`` of the slicer (``decision`` and ``slicer_in`` are not used)
   * - ``loop``
     - ``dfy_loop_if.unit``
     - ``mode``, ``shift``, ``restart``, ``freeze``, force, ``snap_req``, ``read_index`` in; ``read_data``
       (registered) and ``sat_event`` (OR of two flops) out
   * - ``timing``
     - ``dfy_timing_if.ec``
     - ``role_master``, ``slip_fwd``, ``slip_bwd``
   * - ``cfg``
     - ``dfy_cfg_if.ec_unit``
     - ``ec.bulk_delay``, ``ec.leak_shift``, ``ec.leak_interval``, ``ffe.main_pos`` and ``tx_active`` in;
       ``tx_illegal`` out (registered)

The parameter ``TAPS`` (default ``EC_TAPS`` = 80) sets the filter length. It must be at least 2; every
equation below holds for any length, with 79 replaced by TAPS - 1.

Notation
--------

Cycle c is the clock period after edge c, and a value "in cycle c" is the value of a signal during that
period. A register loaded at edge c+1 from a value computed in cycle c shows it in cycle c+1.

The transmit symbol of cycle c is s[c] = +1 for ``SYM_POS`` (2'b01), -1 for ``SYM_NEG`` (2'b11) and 0 for
``SYM_ZERO`` (2'b00) and for the illegal code 2'b10. An illegal code also raises ``cfg.tx_illegal`` in cycle
c+1, for one clock per illegal symbol.

The filter does not see s directly but the bulk-delayed symbol b, which is registered:

.. math::

   b[c+1] = s[c - B(c)]

where B(c) = ``cfg.ec.bulk_delay`` (0 to 31) in cycle c. For a constant bulk delay B, b[c] = s[c - 1 - B].
A reset clears the whole history, so b and s count as 0 for every cycle up to the last cycle with ``rst_n``
low. The symbol history advances every clock, with or without a valid receive sample.

Coefficients are 24-bit signed accumulators w_k, k = 0 to 79, with 10 fraction bits in SAMPLE units: w = 1024
is one SAMPLE LSB (a quarter ADC LSB). w_k(c) is the value of tap k in cycle c.

Echo estimate
-------------

With constant coefficients the estimate for the ADC sample of cycle m is

.. math::

   \mathrm{est}[m] = \mathrm{sat}_{14}\Big(\Big\lfloor \frac{512 + \sum_{k=0}^{79} w_k\, s[m - B - k]}{1024}
   \Big\rfloor\Big)

that is, the sum rounded half up to whole SAMPLE units and saturated to [-8192, 8191]. ``echo.estimate``
holds est[m] in cycle m+2 (``LAT_FE_ECHO``). The contribution of tap k to est[m] is added in cycle m+1-k,
with the value w_k has in that cycle. While the taps change, est[m] therefore uses w_k(m+1-k), not the
current values.

The filter registers are P_1 to P_79, each 31 bits wide (``EC_COEF_W`` + ceil(log2(TAPS + 1))), which holds
the largest sum of 80 coefficients plus the rounding constant, so no partial sum can wrap. Write P_80 = 512
for the constant at the tail. In every cycle c each stage forms

.. math::

   S_k(c) = P_{k+1}(c) + w_k(c)\, b[c], \qquad k = 0 \ldots 79

and without a slip the edge loads

.. math::

   P_k(c+1) = S_k(c) \quad (k = 1 \ldots 79), \qquad
   \mathrm{estimate}(c+1) = \mathrm{sat}_{14}\big(S_0(c) \gg 10\big)

where ``>>`` is an arithmetic shift (floor). P_k holds the partial sum of taps k to 79 for the sample of
cycle c-1+k. Reset loads every P_k with 512 and the estimate with 0, which is the state of a filter whose
taps have been zero forever, so the estimate is valid from the first cycle after reset.

A model can also keep one accumulator per sample: in cycle c, for k = 79 down to 0, the sample m = c-1+k
takes w_k(c) b[c] (the sample m = c+78 starts from 512 with its tap-79 term), and the sample c-1 is then
complete.

Adaptation
----------

Error and step
~~~~~~~~~~~~~~

In cycle c the unit selects the error e(c) and registers the step for cycle c+1:

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - ``loop.mode`` in cycle c
     - e(c)
     - step valid V(c+1)
   * - TRAIN
     - ``echo.residual``
     - 1
   * - TRACK, TRACK_FD
     - ``err.error``
     - ``err.valid`` in cycle c
   * - HOLD
     - ``err.error`` (unused)
     - 0

With s = ``loop.shift`` in cycle c, the step register takes

.. math::

   \Delta(c+1) = \Big\lfloor \frac{e(c)\cdot 2^{10} + 2^{s-1}}{2^{s}} \Big\rfloor \quad (s \ge 1),
   \qquad \Delta(c+1) = e(c)\cdot 2^{10} \quad (s = 0)

so Δ is e 2^-s in SAMPLE units, rounded half up, in coefficient LSBs. It fits in 24 bits for every shift,
and for s of 24 or more it is always 0. A flag T(c+1) records whether the step came from TRAIN, which picks
the regressor window below. Reset clears Δ, V and T.

Both errors are treated as SAMPLE units. The residual is one. The slicer error is in Z units, and Z = SAMPLE
times g c, with g = AGC gain / 1024 and c = FFE main tap / 16384, so in tracking the loop gain is g c (see
`Loop delay and step range`_).

Regressors
~~~~~~~~~~

The regressor of tap k in the update cycle c is the symbol that multiplied tap k in the estimate of the
error's sample:

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - T(c)
     - r_k(c)
     - Error sample (constant B and p)
   * - 1 (training)
     - b[c - 3 - k]
     - m = c - 1 - ``LAT_FE_RESIDUAL`` = c - 4, r_k = s[m - B - k]
   * - 0 (tracking)
     - b[c - k - 1 - D(c - k - 1)], D(t) = 10 + p(t)
     - m = c - 1 - (``LAT_FE`` + ``lat_ffe(p)`` + ``LAT_DFE``) = c - 12 - p, r_k = s[m - B - k]

Here p(t) = ``cfg.ffe.main_pos`` in cycle t. The training window is part of the symbol history. The tracking
window is a second 80-entry shift register fed from the history at the tap ``LAT_FE + LAT_FFE_PIPE +
LAT_DFE - 1 + p``, so both windows are always filled and a change of mode takes effect at once. After a change
of ``main_pos`` the tracking window is mixed for 80 cycles, and after a change of ``bulk_delay`` both windows
and the filter input are mixed for 83 cycles. Change either only while the loop is in HOLD or frozen.

Update, leakage, restart, shift and force
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In cycle c the unit adapts when

.. math::

   A(c) = (\mathrm{mode} \ne \mathrm{HOLD}) \wedge \neg\,\mathrm{freeze} \wedge \mathrm{tx\_active}

all in cycle c. The LMS update is enabled when U(c) = A(c) and V(c). The next coefficient is built in five
steps, each one overriding the ones before it:

1. Update or leak. If L(c) (below) and k = ptr(c): raw_k = w_k - a(c). Otherwise, if U(c):
   raw_k = w_k + r_k(c) Δ(c). Otherwise raw_k = w_k.
2. Saturate: u_k = raw_k clamped to [-8388608, 8388607].
3. Restart: if ``loop.restart`` in cycle c, u_k = 0 for every tap.
4. Slip shift (see `Master slips`_): forward, w'_k = u_{k-1} and w'_0 = 0; backward, w'_k = u_{k+1} and
   w'_79 = 0; otherwise w'_k = u_k.
5. Force: if ``force_valid`` and ``force_index`` < 80, w'_index takes ``force_data`` read as a signed
   32-bit number and clamped to the 24-bit range. An index of 80 or more is ignored.

Then w_k(c+1) = w'_k. So tap k moves by 2^-s e s[m-B-k] SAMPLE units per update, the LMS step for
r = echo - est.

Leakage visits one tap per leak step in round robin. A 16-bit counter counts adaptation cycles down, and a
cycle with A(c) and a zero count is a leak step L(c), provided ``cfg.ec.leak_shift`` (ℓ) is not 0. On every
adaptation cycle the counter reloads with max(``leak_interval`` - 1, 0) when it is 0 and decrements
otherwise. The leak pointer ptr advances by one (modulo 80) on every leak step. The leak amount is read one
cycle ahead from the tap the pointer will show next:

.. math::

   \mathrm{ptr}' = (\mathrm{ptr} + L(c)) \bmod 80, \qquad a(c+1) = w_{\mathrm{ptr}'}(c) \gg \ell(c)

and a(c+1) = 0 when ℓ(c) = 0 or when a force, a forward slip shift or a backward slip shift happens in cycle
c (these may replace the value the amount was read from). The leaked tap skips its LMS term in that cycle.
Each tap therefore loses floor(w / 2^ℓ) once every 80 leak steps, that is, once per 80 x ``leak_interval``
adaptation cycles (interval 0 counts as 1). Leakage moves a tap toward zero: a positive tap below 2^ℓ no
longer leaks, a negative one always loses at least one LSB. ``restart`` and reset clear the counter, the
pointer and the amount, so the first adaptation cycle after them is a leak step for tap 0. The default ℓ = 0
switches leakage off.

Because A(c) includes ``tx_active``, updates and leakage stop while the local transmitter has been silent
for 32 symbols, and the trained taps survive any window in which it is off. Freeze and HOLD keep every tap,
the leak counter, pointer and amount. A master slip still shifts the taps in HOLD and while frozen, because
the shift follows the sampling phase rather than adaptation.

``loop.sat_event`` is high in cycle c+1 when, in cycle c, any raw_k was outside the 24-bit range (whatever
steps 3 to 5 then did with it) or S_0(c) >> 10 was outside the SAMPLE range. Both flags are registered
separately and ORed at the port.

Snapshot and readback
~~~~~~~~~~~~~~~~~~~~~

``snap_req`` in cycle c copies w_k(c) of all 80 taps into the shadow at edge c+1, so the shadow holds the
values before that edge's update and force. ``read_data`` in cycle c+1 is shadow[``read_index``] as it was in
cycle c, sign-extended to 32 bits, and 0 for an index of 80 or more. The shadow is not reset: the register
bank treats the snapshot as invalid until the first request after a reset. A snapshot request during reset
is ignored.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case in one cycle
     - Result at the next edge
   * - force and update of the same tap
     - the force wins, the update of that tap is dropped, the other taps update
   * - force and the leak step of the same tap
     - the force wins; the next leak amount is 0
   * - force and ``restart``
     - the forced tap takes the force value, every other tap clears
   * - force and a slip shift
     - every tap shifts, then the forced index takes the force value
   * - ``restart`` and update or leak
     - all taps clear, the leak state clears
   * - ``restart`` and a slip shift
     - all taps clear; the filter's partial sums are still realigned
   * - ``snap_req`` and force or update
     - the shadow takes the values from before the edge, without the force or update
   * - ``snap_req`` and ``read_index``
     - ``read_data`` shows the old shadow, the new one from the next read on
   * - force while frozen, in HOLD or with the transmitter off
     - the force is applied

``restart`` clears only the coefficients and the leak state. The partial sums drain as for any coefficient
change, so after a restart in cycle c (and no update after it) the estimate is 0 from cycle c+81 on.

Loop delay and step range
-------------------------

A value of tap k that first shows in cycle t is in the estimate of the sample of cycle t+k-1, whose error
reaches the unit LAT_err cycles after that sample, is scaled in the next cycle and changes the tap at the
edge after. The loop delay of tap k, from the cycle a value shows to the cycle its own update shows, is

.. math::

   L_k = k + \mathrm{LAT\_err} + 1

.. list-table::
   :header-rows: 1
   :widths: 20 30 25 25

   * - Mode
     - LAT_err (error after the sample)
     - L_0
     - L_79
   * - TRAIN
     - ``LAT_FE_RESIDUAL`` = 3
     - 4
     - 83
   * - TRACK, TRACK_FD
     - ``LAT_FE`` + ``lat_ffe(p)`` + ``LAT_DFE`` = 11 + p
     - 12 + p
     - 91 + p (94 for p = 3, 106 for p = 15)

For equiprobable ternary symbols (E[s^2] = 2/3) the mean coefficient error of tap k follows
v(n+1) = v(n) - μ G (2/3) v(n - L_k + 1), with μ = 2^-shift and G the gain from the residual to the error
(1 in training, g c in tracking). That recursion is stable for

.. math::

   2^{-\mathrm{shift}}\, G\, \tfrac{2}{3} < 2 \sin\frac{\pi}{2\,(2 L_k - 1)}

and the last tap, with the longest delay, sets the limit. The largest gain in the tracking path is the largest
AGC gain times the largest main tap, 16383/1024 x 32767/16384 = 32.0.

.. list-table::
   :header-rows: 1
   :widths: 28 12 14 16 30

   * - Case
     - G
     - L_79
     - Bound on μ
     - Allowed shift
   * - Training
     - 1
     - 83
     - 0.0286
     - 6 and up
   * - Tracking, p = 0
     - 32
     - 91
     - 8.1e-4
     - 11 and up
   * - Tracking, p = 3
     - 32
     - 94
     - 7.9e-4
     - 11 and up
   * - Tracking, p = 15
     - 32
     - 106
     - 7.0e-4
     - 11 and up

The default gear tables stay inside these ranges with margin at their top gear:

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Table
     - Shifts, gear 0 to 3
     - Dwell (x 16 symbols)
   * - ``SCHED_EC_TRAIN``
     - 7, 9, 11, 13 (3.7x below the bound at gear 0)
     - 64, 128, 256, final
   * - ``SCHED_EC_TRACK``
     - 12, 13, 14, 16 (2.9x below the bound at G = 32, p = 15)
     - 128, 256, 256, final

In simulation at G = 32 and p = 15 the tracking loop converges at shift 12 and 11 and stays at about 5 dB of
echo return loss enhancement at shift 10, which agrees with the bound. The time constant of a gear is about
1.5 x 2^shift / G symbols, so the tracking top gear takes about 1500 symbols at a typical G of 4.

Master slips
------------

In the master, ``pi_code`` sets the ADC sampling instant inside the symbol, so the echo seen in the samples
depends only on the wrapped code. At a forward wrap (127 to 0) the sampled echo moves one tap toward the tail,
at a backward wrap (0 to 127) one tap toward the head. The bulk delay stays fixed, and the coefficients and
the partial sums in flight move by one tap so that every estimate from the first sample taken at the new
code on uses the shifted taps. In the slave, and in the master without ``role_master``, slips change nothing.

``timing.slip_fwd`` or ``slip_bwd`` in cycle t0, with ``role_master`` in that cycle, marks the sample taken
in cycle t0, which is on ``adc_data`` in cycle m0 = t0 + ``LAT_AFE_NOMINAL``. The unit delays the pulse by
``LAT_AFE_NOMINAL`` + ``LAT_FE_ECHO`` - 2 = 2 clocks and realigns in cycle R = m0, at the edge where P_1
receives the sample m0. Both slips in one cycle cancel. A forward slip costs no estimate; the front end drops
the repeated sample, but the echo canceller runs every clock regardless.

In the realignment cycle R the chain loads, instead of the normal values:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Slip
     - Loads at edge R+1
   * - forward
     - P_k(R+1) = P_k(R) + w_{k-1}(R) b[R] - w_79(R) b[R - 80 + k] for k = 1 to 79 (the sum the stage below
       would form, less the old last tap, which leaves the filter); the estimate stage is unchanged
   * - backward
     - P_k(R+1) = S_{k+1}(R) for k = 1 to 78 and P_79(R+1) = 512 (the sum the stage above forms; the new
       last tap starts empty)

and the coefficient shift of step 4 above happens at the same edge. The vacated tap is filled with 0 in both
directions. At the head this is exact, because the bulk delay leaves one tap of margin ahead of the echo.
At the tail the dropped or empty tap lies beyond the 80 taps, where the echo has decayed.

With the default bulk delay of 2, and a transmitter that launches the symbol of cycle t at edge t+1 with a
2-cycle AFE, the echo head is at lag 3 (tap 1) for codes near 127 and at lag 4 (tap 2) for codes near 0, so
tap 0 is the margin and every wrap keeps the head inside the filter.

With coefficients that do not change apart from the shift, every estimate equals the direct form above with
the shifted taps from sample m0 on and the old taps before it, for any sequence of slips, back-to-back ones
included. While the taps adapt the forward realignment subtracts the current w_79 rather than the value it
had when each partial sum took its tap-79 term, so the estimates of the 78 samples in flight differ from the
transposed-time form by (w_79 then - w_79 now) x b. The regressor windows are not realigned: the 3 updates in
training (11 + p in tracking) whose error samples were taken before the slip go to the shifted tap positions.
Both effects are within one update step.

Checker
-------

``dfy_echo_canceller_chk``, bound by ``dfy_echo_canceller_bind.sv``, asserts:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Meaning
   * - ``a_coef_saturates``
     - on every tap without force, restart or shift, the next value equals the wide sum w + r Δ (or
       w - a) clamped to 24 bits, so no coefficient wraps
   * - ``a_sat_event_on_saturation``
     - an out-of-range sum raises ``sat_event`` in the next cycle
   * - ``a_partial_sum_bounded``
     - \|P_k - 512\| <= (80 - k) 2^23 for every stage, so no partial sum wraps
   * - ``a_estimate_direct_form``
     - when the taps have not changed (apart from slip shifts) for 79 cycles, the estimate equals the direct
       form of the taps of the previous cycle over the checker's own symbol history, with the
       ``LAT_FE_ECHO`` alignment; this also checks every slip realignment
   * - ``a_regressor_aligned``
     - every regressor used in an update equals s[m - B - k] for the error's sample, with m from
       ``LAT_FE_RESIDUAL`` or ``LAT_FE + lat_ffe(p) + LAT_DFE``
   * - ``a_force_wins``
     - a force to tap i shows in w_i in the next cycle, whatever else happened
   * - ``a_freeze_keeps_state``, ``a_tx_off_keeps_taps``, ``a_no_update_when_off``
     - freeze, HOLD or a silent transmitter leave every tap unchanged and raise no update or leak step
   * - ``a_restart_clears``, ``a_slip_shifts_taps``
     - restart clears the taps that are not forced; a slip shift without update, leak or force moves every
       tap by one
   * - ``a_slip_timing``, ``a_slip_from_master``, ``a_slips_exclusive``, ``a_shift_one_way``
     - a master slip shifts exactly 2 cycles later and only a master slip shifts
   * - ``a_leak_only_when_enabled``, ``a_readback``, ``a_tx_illegal``
     - leak steps only with ℓ > 0; ``read_data`` against the checker's own shadow; the illegal-code flag

Verification
------------

The unit testbench (``dv/ec``, ``make test-ec``) drives the five interfaces directly, runs a cycle-level
model next to the unit and compares ``estimate``, ``read_data``, ``sat_event`` and ``tx_illegal`` in every
cycle. The model keeps one accumulator per sample, as described above, rather than the register chain. The
checker is bound in every run. Each test runs from random initial state (``+verilator+rand+reset+2``) with
seed 7.

.. list-table::
   :header-rows: 1
   :widths: 16 52 32

   * - Test
     - What it does
     - Result
   * - ``ec_train``
     - known echo (head at lag 3, reflections, slow tail), noise 0.5 SAMPLE rms, 0.5 % illegal codes, the
       default training gears
     - ERLE 67.3 dB, tap error -74.2 dB, every illegal code flagged
   * - ``ec_track``
     - DR-6: tracking top gear (shift 12) at G = 32.0 and p = 15, from zero taps, 3 % invalid errors; then the
       smallest allowed shift 11; then the training top gear
     - ERLE 65.9, 56.2 and 66.0 dB, no saturation
   * - ``ec_slip``
     - DR-4: 64 master slips (forward, backward, back-to-back) and 6 slave slips on random static taps at bulk
       delays 2, 0 and 31; then 8 slips while adapting with an echo that moves with the slips
     - estimate equal to the direct form with shifted taps in about 8700 samples; ERLE 67 to 68 dB after
       every slip
   * - ``ec_leak``
     - zero error with ℓ = 3 on taps up to 2^22; random error (shift 8, ±127) with ℓ = 4
     - every tap decays monotonically to 0..7; peak 25k against the bound 650k, no growth
   * - ``ec_freeze``
     - freeze for 4000 cycles and HOLD for 3000 cycles during training, leakage on
     - taps unchanged, ERLE 57.7 dB after release
   * - ``ec_tx_off``
     - DR-8: 30000 cycles with the transmitter off, random error, leakage every cycle
     - taps unchanged; all 80 move again after the transmitter resumes
   * - ``ec_force``
     - 40 forces during updates and leakage (in-range, out-of-range and random 32-bit words), force with
       restart, force in the cycle of each slip shift, index beyond the taps, saturation at shift 0
     - force wins in every case; 1998 saturation events, none wrapped
   * - ``ec_snapshot``
     - snapshot in the cycle of a force (10 times), snapshots during adaptation, reads beyond the taps
     - shadow holds the value before the force
   * - ``ec_reset``
     - reset in mid-traffic with a force, a snapshot and a read in the first cycle after it; restart
     - state cleared, first-cycle requests taken, estimate 0 within 81 cycles of the restart

Implementation
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Figure
   * - Flops
     - 6795 at 80 taps: 24-bit coefficient, 31-bit partial sum and 24-bit shadow per tap, symbol history and
       windows
   * - Cells
     - 84,100 at 80 taps (about 1,050 per tap: filter stage about 515, coefficient with shadow about 510), Yosys
       mapped to the SG13G2 typical library
   * - Slip realignment
     - about 240 cells per tap of the above (3-input add, muxes); backward-only realignment would be muxes
   * - Timing
     - 16-tap build after global placement and OpenROAD repair, slow corner (1.08 V, 125 C), not routed:
       14.88 ns met with 0.10 ns slack, with 2 ns input delay on the configuration ports; the longest paths
       are the leak-step decision into every coefficient adder and the symbol broadcast into the filter
       stages

The leakage is round robin so that one shared shifter serves all taps. A leak on every tap at once would need
80 barrel shifters and a third adder input per tap, about 270 cells per tap more.
