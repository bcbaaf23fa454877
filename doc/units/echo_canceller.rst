Echo canceller
==============

The echo canceller (``dfy_echo_canceller``) predicts the echo of the local transmitter in every ADC sample
and hands the estimate to the front end, which subtracts it before the AGC. The estimate is the sum of an
80-tap FIR filter on the ternary transmit symbols behind a fixed, programmable bulk delay and a one-pole tail
section that continues the filter beyond its last tap. Because the symbols are -1, 0 or +1, every tap is an
add, a subtract or nothing, and the filter needs no multiplier. The tail section models the long,
low-frequency tail that the coupling high-pass of the line puts on the echo. It is a shift-and-add recursion
on the symbols with a pole set by a register, scaled by one adapted gain.

The filter is in transposed form, so the clock never sees more than one add per stage. Each stage keeps the
partial sum of its own tap and every tap behind it for one future sample, and every clock all stages add
their term for the newest symbol and pass the sum one stage toward the output. The chain adds each
coefficient rounded to 4 fraction bits, which keeps the partial sums at 25 bits. A coefficient change at tap
k reaches the estimate k clocks later, which is why the adaptation loop delay grows along the filter (see
`Loop delay and step range`_).

All 80 coefficients and the tail gain adapt every clock by delayed LMS. In training the error is the echo
residual that the front end forms while the far end is silent. In tracking it is the slicer error, paired
with the symbols of the sample that held the FFE main-tap cursor, also across the bubbles of forward slips.
The step is a power of two set by the sequencer's gear. For the tail gain it is also scaled down by the
present tail state and capped by the pole, and its error is bounded at a few times its own running mean.
A round-robin leakage pulls the coefficients toward zero at a programmable rate, the tail gain 4096 times
more slowly than a tap, and freeze, HOLD and a silent local transmitter stop both.

At a master slip the taps shift by one and the partial sums in flight move one stage, while the tail section
runs on. The one term that the move leaves wrong in each of the next 79 estimates is corrected at the output
(see `Master slips`_).

The unit has four modules. ``dfy_ec_chain`` is the transposed filter with the slip realignment, the output
correction and the output rounding. ``dfy_ec_coef_bank`` holds the coefficient accumulators with update,
leakage, restart, slip shift and force, and the snapshot shadow with its readback. ``dfy_ec_tail`` holds the
tail recursion, its product pipeline and the tail gain with its own update pipeline. ``dfy_echo_canceller``
keeps the transmit symbol history, both regressor windows, the bubble record, the error scaling, the
adaptation gate, the leak timer and the slip delay, and connects everything to the interfaces. The taps'
step and g's step are scaled by the block's shared loop step scaler ``dfy_loop_step``, one instance in
``dfy_echo_canceller`` for all 80 taps and one in ``dfy_ec_tail``.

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
     - ``valid`` and ``error`` of the slicer (``decision`` and ``slicer_in`` are not used). ``valid`` also
       marks the bubbles (see `Regressors`_).
   * - ``loop``
     - ``dfy_loop_if.unit``
     - ``mode``, ``shift``, ``restart``, ``freeze``, force, ``snap_req``, ``read_index`` in; ``read_data``
       (registered) and ``sat_event`` (OR of flops) out
   * - ``timing``
     - ``dfy_timing_if.ec``
     - ``role_master``, ``slip_fwd``, ``slip_bwd``
   * - ``cfg``
     - ``dfy_cfg_if.ec_unit``
     - ``ec.bulk_delay``, ``ec.leak_shift``, ``ec.leak_interval``, ``ec.tail_k1``, ``ec.tail_k2``,
       ``ec.tail_add``, ``ffe.main_pos`` and ``tx_active`` in; ``tx_illegal`` out (registered)

The parameter ``TAPS`` (default ``EC_TAPS`` = 80) sets the filter length. It must be at least 4. Every
equation below holds for any length, with 80 replaced by TAPS, 79 by TAPS - 1 and 76 by TAPS - 4. The tail
gain keeps coefficient index ``EC_TAIL_INDEX`` = 127 for every length.

Notation
--------

Cycle c is the clock period after edge c, and a value "in cycle c" is the value of a signal during that
period. A register loaded at edge c+1 from a value computed in cycle c shows it in cycle c+1. The value of
any configuration field is the one it has in the cycle named.

The transmit symbol of cycle c is s[c] = +1 for ``SYM_POS`` (2'b01), -1 for ``SYM_NEG`` (2'b11) and 0 for
``SYM_ZERO`` (2'b00) and for the illegal code 2'b10. An illegal code also raises ``cfg.tx_illegal`` in cycle
c+1, for one clock per illegal symbol.

The filter does not see s directly but the bulk-delayed symbol b, which is registered:

.. math::

   b[c+1] = s[c - B(c)]

where B(c) = ``cfg.ec.bulk_delay`` (0 to 31) in cycle c. For a constant bulk delay B, b[c] = s[c - 1 - B].
A reset clears the whole history, so b and s count as 0 for every cycle up to the last cycle with ``rst_n``
low. The symbol history advances every clock, with or without a valid receive sample, and holds b[c - i] in
entry i in cycle c.

Coefficients are 24-bit signed accumulators w_k, k = 0 to 79, with 10 fraction bits in SAMPLE units: w = 1024
is one SAMPLE LSB (a quarter ADC LSB). The tail gain g has the same format and range, and it is the top 24
bits of a 36-bit accumulator G (see `Tail gain update`_). w_k(c) and g(c) are the
values in cycle c.

The chain adds each coefficient rounded half up to ``EC_CHAIN_FRAC`` = 4 fraction bits and saturated to the
18-bit (``EC_CHAIN_W``) range:

.. math::

   \rho(w) = \min\Big(\Big\lfloor \frac{w + 32}{64} \Big\rfloor,\ 131071\Big)

so ρ runs from -131072 to 131071 in units of 1/16 SAMPLE. Only w >= 8388576 saturates. For example
w = 1000 gives ρ = 16, w = -1000 gives ρ = -16 and w = 8388607 gives 131071.

Echo estimate
-------------

With constant coefficients and no slip in the last 79 cycles, the estimate for the ADC sample of cycle n is

.. math::

   \mathrm{est}[n] = \mathrm{sat}_{14}\Big(\Big\lfloor \frac{8 + \sum_{k=0}^{79} \rho(w_k)\, s[n - B - k]
   + T[n]}{16} \Big\rfloor\Big)

that is, the sum of the rounded taps and the tail term (below), both in 1/16 SAMPLE, rounded half up to whole
SAMPLE units and saturated to [-8192, 8191]. ``echo.estimate`` holds est[n] in cycle n+2 (``LAT_FE_ECHO``).
The contribution of tap k to est[n] is added in cycle n+1-k, with ρ(w_k) of that cycle. While the taps change,
est[n] therefore uses w_k(n+1-k), not the current values.

The filter registers are P_1 to P_79, each 25 bits wide (``EC_CHAIN_W`` + ceil(log2(TAPS + 1))), which holds
the sum of 80 rounded coefficients plus the rounding constant, so no partial sum can wrap. Write P_80 = 8 for
the constant at the tail. In every cycle c each stage forms

.. math::

   S_k(c) = P_{k+1}(c) + \rho(w_k(c))\, b[c], \qquad k = 0 \ldots 79

and without a slip the edge loads P_k(c+1) = S_k(c) for k = 1 to 79. P_k holds the partial sum of taps k to
79 for the sample n = c-2+k, and S_k(c) the sum of taps k to 79 for the sample n = c-1+k. Reset loads every P_k
with 8, which is the state of a filter whose taps have been zero forever.

The output stage adds the tail term and the slip correction X (see `Master slips`_) to the finished sum of
sample c-1 and registers the estimate:

.. math::

   O(c) = S_0(c) + T_q(c) + X(c), \qquad \mathrm{estimate}(c+1) = \mathrm{sat}_{14}\big(O(c) \gg 4\big)

where ``>>`` is an arithmetic shift (floor) and T_q(c) = T[c-1]. O is 27 bits wide and cannot wrap. Reset
clears the estimate.

A model can also keep one accumulator per sample: in cycle c, for k = 79 down to 0, the sample n = c-1+k
takes ρ(w_k(c)) b[c] (the sample n = c+78 starts from 8 with its tap-79 term), and the sample c-1 is then
complete and takes T[c-1] and X(c).

Tail section
------------

Pole
~~~~

The tail section continues the filter with an exponential of pole a that starts at lag 80:

.. math::

   u[n] = a\, u[n-1] + s[n - B - 80], \qquad t[n] = g\, u[n]

The pole comes from ``EC_TAIL`` (``cfg.ec.tail_k1`` = K1, ``tail_k2`` = K2, ``tail_add`` = ADD):

.. math::

   a = 1 - 2^{-K_1} + 2^{-K_2} \ (\mathrm{ADD} = 1), \qquad a = 1 - 2^{-K_1} - 2^{-K_2} \ (\mathrm{ADD} = 0)

The second term is used only when K2 > K1. With K2 = 0 or K2 <= K1 the pole is 1 - 2^-K1, so a < 1 always.
K1 = 0 switches the tail section off: u is held at 0, so t = 0, and g neither updates nor leaks. Force,
snapshot and readback of g still work.

Software derives the register from the coupling corner f_c of the line. With T = 15 ns, 1 - a should be
1 - exp(-2π f_c T), and software takes the K1, K2 and ADD whose 2^-K1 - 2^-K2 (ADD = 1) or 2^-K1 + 2^-K2
(ADD = 0) has the smallest relative error to that value. For example, 150 kHz asks for 1 - a = 0.01404, and
the best word is K1 = 6, K2 = 9, ADD = 1 (0.01367, 2.6 % low), ``EC_TAIL`` = 0x00010906. The 4 kHz corner gives
K1 = 11, K2 = 13, ADD = 1 (0x00010D0B) and the 400 kHz corner K1 = 5, K2 = 8, ADD = 0 (0x00000805).

Recursion
~~~~~~~~~

u is a signed ``EC_TAIL_U_W`` = 30 bit register U with ``EC_TAIL_U_FRAC`` = 12 fraction bits, in symbol units
(4096 is one symbol). The shifted terms are rounded toward zero in total, so that U decays to exactly 0 once
the input is 0:

.. math::

   D_1 = \mathrm{sign}(U) \Big\lceil \frac{|U|}{2^{K_1}} \Big\rceil, \qquad
   D_2 = \mathrm{sign}(U) \Big\lfloor \frac{|U|}{2^{K_2}} \Big\rfloor

.. math::

   U(c+1) = U(c) - D_1 \pm D_2 + 4096\, b[c - 76]

with +D_2 for ADD = 1, -D_2 for ADD = 0 and D_2 = 0 when K2 <= K1, all with the K1, K2 and ADD of cycle c.
When K1(c) = 0, U(c+1) = 0. Reset clears U. The recursion runs every clock like the symbol history, with no
multiplier in its one-clock loop, and nothing but reset and K1 = 0 changes it: restart, freeze, HOLD, the
transmitter gate and slips leave it alone. b[c-76] is entry 76 of the symbol history, so U(c) = u[c+2] for a
constant bulk delay.

For example, with K1 = 2, K2 = 0 and U = 4096 after the last nonzero symbol, U takes 3072, 2304, 1728, 1296,
972, 729, 546 and so on down to 3, 2, 1 and 0. With U = -5, K1 = 2: D_1 = -2 and U becomes -3.

U cannot leave ±(2^(K1+13) + 4096). At the largest K1 of 15 that is 2^28 + 4096, below 2^29 and inside the
30-bit register, and R then stays within its 22 bits, so U needs no saturation. The checker asserts the
bound.

Product
~~~~~~~

The product uses u rounded half up to 4 fraction bits and g's full accumulator:

.. math::

   R(c+1) = \Big\lfloor \frac{U(c) + 128}{256} \Big\rfloor \qquad (22 \text{ bits, so } R(c) = u_r[c+1])

.. math::

   Q(c+1) = g(c)\, R(c) \qquad (46 \text{ bits, the multiply alone in its cycle})

.. math::

   T_q(c+1) = \mathrm{clamp}_{26}\Big(\Big\lfloor \frac{Q(c) + 512}{1024} \Big\rfloor\Big)

so that T_q(c) = T[c-1] with

.. math::

   T[n] = \mathrm{clamp}_{26}\Big(\Big\lfloor \frac{g(n-1)\, u_r[n] + 512}{1024} \Big\rfloor\Big)

in 1/16 SAMPLE. clamp_26 limits to [-2^25, 2^25 - 1], which is far outside the SAMPLE range, so the clamp
only decides that the estimate saturates. T[n] uses g of cycle n-1, the cycle before the estimate of sample
n is formed. Reset clears R, Q and T_q.

The rounded value u_r[n] is also the regressor of g (below). A delay line of 28 entries keeps u_r for the
error's sample.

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

   \Delta(c+1) = \mathrm{sgn}(e(c)) \Big\lfloor \frac{|e(c)| \cdot 2^{10} + 2^{s-1}}{2^{s}} \Big\rfloor
   \quad (s \ge 1), \qquad \Delta(c+1) = e(c)\cdot 2^{10} \quad (s = 0)

so Δ is e 2^-s in SAMPLE units in coefficient LSBs, rounded to the nearest LSB with a tie rounded away from
zero. This is the rule of the shared loop step scaler ``dfy_loop_step`` that every loop of the block uses.
An error and its negative give opposite steps, so a zero-mean error gives a zero-mean step at every shift.
For example, at s = 13 the errors 12 and -12 give the steps 2 and -2, and 3 gives 0. Δ fits in 24 bits for
every shift. It is 0 for every s of 25 or more, and at s = 24 only e = -8192 gives a step (-1). A flag
T(c+1) records whether the step came from TRAIN, which picks the regressor window below. Reset clears Δ, V
and T.

Both errors are treated as SAMPLE units. The residual is one. The slicer error is in Z units, and Z = SAMPLE
times G_z, with G_z = AGC gain / 1024 x FFE main tap / 16384, so in tracking the loop gain is G_z (see
`Loop delay and step range`_).

Regressors
~~~~~~~~~~

The regressor of tap k in the update cycle c is the symbol that multiplied tap k in the estimate of the
error's sample m, r_k(c) = s[m - B - k] for constant B. In training m = c - 4 (``LAT_FE_RESIDUAL`` + 1 before
the update). In tracking the error belongs to the sample that held the FFE main-tap cursor, p =
``cfg.ffe.main_pos`` valid samples behind the newest sample of the FFE delay line. Without a bubble that is
m = c - 12 - p, and with one bubble among those p+1 samples it is one sample earlier.

A bubble is a sample that the front end marks invalid at a forward slip. The FFE and DFE pass the front end's
valid flag through a fixed pipeline, so ``err.valid`` is low in exactly the cycle that would have carried the
bubble's error, ``LAT_FFE_PIPE`` + ``LAT_DFE`` = 6 cycles after the bubble leaves the front end. Nothing else
lowers ``err.valid`` outside reset, so the unit counts every cycle with ``err.valid`` low as a bubble. A source
that drops an error for any other reason (a unit testbench, for example) must drop the sample with it, or the
next p errors pair with symbols one sample too old. The unit keeps its own record of bubbles from
``err.valid``, in the order of the valid errors:

* V_prev(c) = ``err.valid`` in cycle c-1 (reset clears it).
* Bubble line H_0 to H_13: at every edge c+1 with ``err.valid`` in cycle c, H_0 takes not V_prev(c) and H_j
  takes H_(j-1). Otherwise it holds. Reset clears it. H_j is 1 when the j+1-th valid error before the current
  one came right after an invalid cycle.
* In cycle c, with p = p(c):

  .. math::

     G(c) = (p \ge 1) \wedge \Big(\neg V_\mathrm{prev}(c) \vee \bigvee_{j=0}^{p-2} H_j(c)\Big)

  and G is registered with the step, G_q(c+1) = G(c). Reset clears G_q.

G is 1 when a bubble lies between the main-tap sample and the newest sample of the error, and the unit
counts at most one. Two forward slips less than 128 clocks apart have a backward slip between them, so only
a code that crosses the wrap forward, back and forward again within p+1 samples puts two bubbles among them.
The errors whose span holds both are then paired with symbols one sample off.

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - T(c)
     - r_k(c)
     - Error sample m (constant B and p)
   * - 1 (training)
     - b[c - 3 - k]
     - m = c - 4, r_k = s[m - B - k]
   * - 0 (tracking)
     - W_(k + G_q(c))(c), with W_0(c+1) = b[c - 10 - p(c)] and W_j(c+1) = W_(j-1)(c)
     - m = c - 12 - p - G_q(c), r_k = s[m - B - k]

The training window is part of the symbol history. The tracking window W_0 to W_80 is an 81-entry shift
register fed from history entry 10 + p, so both windows are always filled and a change of mode takes effect
at once. Reset clears W. After a change of ``main_pos`` the tracking window is mixed for 81 cycles, and after a
change of ``bulk_delay`` both windows, the filter input and the tail recursion are mixed (the recursion for
about 2^K1 cycles). Change either only while the loop is in HOLD or frozen.

Update, leakage, restart, shift and force of the taps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In cycle c the unit adapts when

.. math::

   A(c) = (\mathrm{mode} \ne \mathrm{HOLD}) \wedge \neg\,\mathrm{freeze} \wedge \mathrm{tx\_active}

all in cycle c. The LMS update of the taps is enabled when U(c) = A(c) and V(c). The next coefficient is
built in five steps, each one overriding the ones before it:

1. Update or leak. If L(c) (below) and k = ptr(c): raw_k = w_k - a(c). Otherwise, if U(c):
   raw_k = w_k + r_k(c) Δ(c). Otherwise raw_k = w_k.
2. Saturate: v_k = raw_k clamped to [-8388608, 8388607].
3. Restart: if ``loop.restart`` in cycle c, v_k = 0 for every tap.
4. Slip shift (see `Master slips`_): forward, w'_k = v_(k-1) and w'_0 = 0; backward, w'_k = v_(k+1) and
   w'_79 = v_g, the tail gain after its own steps 1 to 3 below; otherwise w'_k = v_k.
5. Force: if ``force_valid`` and ``force_index`` < 80, w'_index takes ``force_data`` read as a signed
   32-bit number and clamped to the 24-bit range. An index of 80 to 126 is ignored, 127 forces g.

Then w_k(c+1) = w'_k. So tap k moves by 2^-s e s[m-B-k] SAMPLE units per update, the LMS step for
r = echo - est.

Tail gain update
~~~~~~~~~~~~~~~~

g adapts by delayed LMS on its true gradient, the tail state of the error's sample:

.. math::

   \Delta g = e_b\; u_r[m]\; 2^{-\mathrm{shift}_g}, \qquad \mathrm{shift}_g = \max\big(\mathrm{loop.shift}
   + \max(2E,\ K_1 - 1) + O,\ K_1 + \mathtt{EC\_TAIL\_SHIFT\_MARGIN}\big)

with ``EC_TAIL_SHIFT_MARGIN`` = 3, the offset O = -3 (``EC_TAIL_NORM_TRAIN`` = 3) for a training step and
O = +4 (``EC_TAIL_NORM_TRACK`` = 4) otherwise, and e_b the bounded error (see `Error bound of g`_). A step
is a training step when its error was selected in TRAIN, which is the flag T that also picks the taps'
training regressor. Training allows the larger step because g's loop delay is far shorter there (see `Loop
delay and step range`_), and tracking takes a much smaller one because the slicer error has a slow part
that would make g wander. E is the bit length of floor(\|u_r[m]\| / 16), the whole-symbol magnitude of the
regressor used in that update. So 2^(E-1) <= \|u\| < 2^E symbols, and E = 0 for \|u\| below one symbol.
For example, u_r = 3200 (200 symbols) gives E = 8, u_r = -24 (1.5 symbols) gives E = 1 and u_r = 15 gives
E = 0.

The step is normalized to the present u by a power of two, but 2E counts as at least K1 - 1
(``EC_TAIL_NORM_FLOOR`` = 1). The mean power of u is E[u^2] = (2/3) / (1 - a^2), about 2^K1 / 3, so K1 - 1
is about the 2E of a typical \|u\| and a small \|u\| never gets a larger step than a typical one. Without
the floor the step grows as 1 / \|u\| when u passes near zero. Every error is then amplified when \|u\|
is small, and in tracking g's noise was 3 times larger (see `Why g's step is regularized and its error
bounded`_). Otherwise g has the same error, mode, validity, gate, force, snapshot and leak schedule as the
taps, but its leak amount is taken in G's LSBs (see `Leakage`_).
The product needs its own pipeline, so g's step reaches g two cycles after the taps' step of the same
error:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Edge
     - Registers loaded
   * - c+1
     - E_1 = e_b(c), M_1 = u_r[m] of the error's sample m (training m = c - 3, tracking m = c - 11 - p(c) -
       G(c)), H_g1 = ``loop.shift``, C_g1 = K1 + 3 and F_g1 = max(K1 - 1, 0) with ``loop.shift`` and K1 of
       cycle c, T_g1 = T(c+1), V_g1 = V(c+1)
   * - c+2
     - P_g = E_1 M_1 (36 bits, the multiply alone in its cycle), H_g2 = max(H_g1 + max(2E, F_g1) + O, C_g1)
       with E from M_1 and O = -3 if T_g1, +4 otherwise, V_g2 = V_g1
   * - c+3
     - Δg = clamp_37(sgn(P_g) floor((\|P_g\| + 2^(h-19)) / 2^(h-18))) for h = H_g2 >= 19,
       clamp_37(P_g 2^(18-h)) for h <= 18, V_g3 = V_g2

Δg is in LSBs of the accumulator G, 2^-12 of an LSB of g. It is P_g 2^(18-h) rounded like the taps' step,
to the nearest LSB with a tie rounded away from zero, by a second instance of ``dfy_loop_step`` with a
pre-scale of 18 and a 6-bit shift. clamp_37 limits to [-2^36, 2^36 - 1], which changes no saturated result
below. u_r[m] is R(m-1), taken in cycle c from a delay line whose entry j (1 to 28) holds R(c-j): entry 4
in training, entry 12 + p + G in tracking. Reset clears all of these registers. Every h of 54 or more gives
Δg = 0, so the implementation may limit H_g2 to 54.

The accumulator G keeps ``EC_TAIL_GAIN_EXTRA`` = 12 fraction bits below g, and g = floor(G / 4096) is what
the tail term, the leak amount, the snapshot, the readback and a backward slip use. The normalized step is
often far below one LSB of g. At the 4 kHz corner in the last training gear (shift 13, \|u\| about 30
symbols, shift_g = 20), an error of 1 SAMPLE moves g by 0.03 LSB, which g alone would round away. In cycle c
the next G is built like a tap, with U_g(c) = A(c) and V_g3(c) and K1(c) != 0:

1. Update or leak. If L(c) and ptr(c) = 80 and K1(c) != 0: raw_G = G - a(c). Otherwise, if U_g(c):
   raw_G = G + Δg(c). Otherwise raw_G = G.
2. Saturate: v_G = raw_G clamped to [-2^35, 2^35 - 1], so g stays in [-8388608, 8388607], and v_g =
   floor(v_G / 4096).
3. Restart: if ``loop.restart``, v_G = v_g = 0.
4. A slip does not change G. A backward slip copies v_g into tap 79 (above).
5. Force: if ``force_valid`` and ``force_index`` = 127, G takes 4096 times ``force_data`` clamped to the
   24-bit range, so g takes the clamped word and the fraction bits clear.

Then G(c+1) = the result. For example, in training at ``loop.shift`` = 7 and K1 = 6, an error of 40 SAMPLE
(inside its bound) with u_r = 3200 (E = 8) gives shift_g = max(7 + 16 - 3, 9) = 20, P_g = 128000 and
Δg = floor((128000 + 2^1) / 2^2) = 32000, that is 7.8 LSB of g. In tracking the same numbers give
shift_g = 27 and Δg = floor((128000 + 2^8) / 2^9) = 250. The same error with u_r = 24 (E = 1) takes 2E
as K1 - 1 = 5, so shift_g = max(9, 9) = 9 in training, P_g = 960 and Δg = 960 x 2^9 = 491520, that is 120
LSB of g. In tracking at ``loop.shift`` = 11 it gives shift_g = 20 instead of 17 without the floor. A
negative tie rounds away from zero as well: P_g = -256 at shift_g = 27 gives Δg = -1, where rounding half
up gave 0.

Error bound of g
~~~~~~~~~~~~~~~~

The error of g's update is limited to a bound β that follows the error's own level. A level register Λ
(22 bits, unsigned, ``EC_TAIL_LEVEL_SHIFT`` = 8 fraction bits, in SAMPLE) keeps a running mean of the
bounded magnitudes over about 256 errors:

.. math::

   \beta(c) = \max\Big(\Big\lfloor \frac{\Lambda(c)}{64} \Big\rfloor,\ 8\Big), \qquad
   e_b(c) = \min\big(\max(e(c), -\beta(c)),\ \beta(c)\big)

.. math::

   \Lambda(c+1) = \Lambda(c) + \Big\lfloor \frac{256\, |E_1(c)| - \Lambda(c)}{256} \Big\rfloor
   \quad \text{if } V_{g1}(c)

so β is 4 times the mean (``EC_TAIL_CLIP_SHIFT`` = 2) and at least ``EC_TAIL_CLIP_MIN`` = 8 SAMPLE. Λ holds
when V_g1 is low. Reset and ``restart`` in cycle c load Λ(c+1) = 2^21, which gives β = 32768, so no error is
bounded until the level has seen the errors. It then falls to their level within about 2,000 errors. Λ
runs on every valid error, also while frozen or with the transmitter off. The taps always take e itself.
E_1 is the bounded error, which the level takes one cycle later, so the bound of cycle c comes from
the errors taken up to cycle c-2.

For example, with Λ = 512 (a mean of 2 SAMPLE) β is 8, and an error of -900 enters g's product as -8. Λ
then becomes 512 + floor((2048 - 512) / 256) = 518. For a Gaussian error the bound sits at about 3.2
standard deviations, so it cuts less than 0.2 % of the errors. Because the level averages bounded
magnitudes, a burst raises β by at most 3/256 per error (about 1.4 times over 30 errors), while a lasting
rise of the error takes β along by a factor of 10 in about 200 errors. The change from the training
residual to the slicer error at the start of window 4 is such a rise.

Leakage
~~~~~~~

Leakage visits one coefficient per leak step in round robin, taps 0 to 79 and then g as position 80. A 16-bit
counter counts adaptation cycles down, and a cycle with A(c) and a zero count is a leak step L(c), provided
``cfg.ec.leak_shift`` (ℓ) is not 0. On every adaptation cycle the counter reloads with
max(``leak_interval`` - 1, 0) when it is 0 and decrements otherwise. The leak pointer ptr advances by one
(modulo 81) on every leak step. The leak amount is read one cycle ahead from the coefficient the pointer will
show next:

.. math::

   \mathrm{ptr}' = (\mathrm{ptr} + L(c)) \bmod 81, \qquad a(c+1) = c_{\mathrm{ptr}'}(c) \gg \ell(c)

with c_80 = g, and a(c+1) = 0 when ℓ(c) = 0, when ``force_valid`` is high in cycle c or when a forward or
backward slip shift happens in cycle c (these may replace the value the amount was read from). Every force
request counts, also one to an index of 80 to 126 that changes no coefficient. The amount is read in every
cycle, whether or not the unit adapts. The leaked coefficient skips its LMS term in that cycle. ``restart``
and reset clear the counter, the pointer and the amount, so the first adaptation cycle after them is a leak
step for tap 0. The default ℓ = 0 switches leakage off.

A tap takes the amount in its own LSBs, raw_k = w_k - a(c). The tail gain takes the same amount in LSBs of
its accumulator, raw_G = G - a(c), and those are 2^-12 of an LSB of g. Because g = floor(G / 4096), the
amount is floor(G / 2^(ℓ+12)), so g loses 2^-(ℓ+12) of itself per visit, 4096 times less than a tap at the
same ℓ. We do this because g's restoring force in tracking is thousands of times weaker than a tap's (see
`Leakage in full-duplex tracking`_). With K1 = 0 the leak step at position 80 changes nothing, but it still
takes its turn.

Every coefficient is visited once per N = 81 x max(``leak_interval``, 1) adaptation cycles. A tap loses
floor(w / 2^ℓ) there and G loses floor(g / 2^ℓ). Both round toward minus infinity, so a positive tap below
2^ℓ or a positive g below 2^ℓ no longer leaks, while a negative one always loses at least one LSB (of w or of
G). For example, at ℓ = 8 a tap at 300000 drops by 1171 to 298829 and one at -300 rises by 2 to -298. A g of
-20000 gives a = -79, so G rises by 79 (0.019 LSB of g), and a g of 100 gives a = 0.

Because A(c) includes ``tx_active``, updates and leakage stop while the local transmitter has been silent for
32 symbols, and the trained coefficients survive any window in which it is off. Freeze and HOLD keep every
tap, G, the leak counter and the pointer. The amount is not kept but read again in every cycle, so the first
leak step after A returns takes the coefficient as it stands then. For example, with ``INTERVAL`` = 256
and ℓ = 8, let a freeze start when the counter is 0 and let the tap under the pointer be forced to 51200
during the freeze. The first adaptation cycle after the freeze is a leak step, and it takes 200 from that
tap. Only if the force came in the last frozen cycle is the amount 0, and the tap then keeps 51200. The
gradient pipeline of g keeps running, but its steps are dropped while A is low. A master slip still shifts
the taps in HOLD and while frozen, because the shift follows the sampling phase rather than adaptation.

``loop.sat_event`` is high in cycle c+1 when a coefficient loaded at edge c+1 had to be clamped, or when
O(c) >> 4 was outside the SAMPLE range. A coefficient is clamped when it takes a v_k or v_g whose raw sum
(raw_k, or raw_G for g) was outside its range (also through the slip shift, and tap 79 through v_g), or a force word outside that
range. Only the value that is loaded counts, as in the other loops. A clamped sum that ``restart`` clears, that
a force to the same coefficient replaces or that a slip shift moves out of the filter (tap 79 forward, tap 0
backward) raises no event. A force to an index of 80 to 126 is not applied and raises none, while a force
with restart, in HOLD, frozen or with the transmitter off raises its event when it clamps. For example, a
force of 0x00800000 to tap 5 loads 8388607 and raises ``sat_event`` in the next cycle, the same word to index
100 changes nothing, and a tap whose update overflows in the cycle it is forced to 0 raises nothing. The
flags are registered separately and ORed at the port.

Drift bound under leakage
~~~~~~~~~~~~~~~~~~~~~~~~~

Leakage keeps a coefficient whose steps are bounded within a fixed range. The bound is stated over a leak
stretch, a run of cycles in which, and in the cycle before its first, ℓ is not 0, ℓ and ``leak_interval``
keep their values, ``restart`` is low and no force and no slip shift happens. Let D be the largest \|Δ(c)\|
over the cycles of the stretch and the cycle before it in which U(c) holds, and D_g the largest \|Δg(c)\|
(in LSBs of G) over the same cycles in which U_g(c) holds and K1(c) != 0. For g the stretch also ends
where K1 changes. With N = 81 x max(I, 1) for I = ``leak_interval``,

.. math::

   B = 2^{\ell}\,(N D + 1) \ \ (\text{LSB of } w), \qquad
   B_G = 2^{\ell + 12}\,(N D_g + 1) \ \ (\text{LSB of } G)

From its first leak step in the stretch on, in cycle t_k, tap k never exceeds max(B, \|w_k(t_k)\|) in
magnitude, and G never exceeds max(B_G, \|G(t_80)\|). In LSBs of g that is \|g\| <= B_G / 4096 =
2^ℓ (N D_g + 1), or \|g(t_80)\| + 1 where that is larger. Before its first leak step a coefficient moves by at
most N D (N D_g for G) from its value at the start of the stretch. A test can take D and D_g from the steps
of the model.

The bound comes from one rotation of the pointer. Between two visits a coefficient takes at most N - 1
steps of at most D. The amount is read one cycle before the visit, so a visit turns a magnitude P into at
most max(P (1 - 2^-ℓ) + D 2^-ℓ + 1, D). A magnitude of at most B before one visit therefore gives at most
B - D (1 - 2^-ℓ) before the next, and a magnitude above B shrinks from visit to visit. The clamp to the
accumulator range only lowers a magnitude. G follows the same argument with ℓ + 12 in place of ℓ. A force, a
restart or a slip shift ends the stretch, because it may drop one visit (the amount of the next leak step is
0) or move a value to a tap whose visit has just passed.

For example, with ℓ = 4, an interval of 1 and training errors of ±127 at shift 8 (D = 508), B is
16 (81 x 508 + 1) = 658,384. At the full-duplex setting below (ℓ = 8, N = 20,736) B is 5.3e6 for D = 1 and
beyond the 24-bit range for any larger D, so there the leakage limits only a slow drift. A coefficient whose
steps have a mean of d LSB per adaptation cycle settles near 2^ℓ N d, 5.3e6 d for a tap.

In full-duplex tracking at that setting the bound is beyond the range in practice. A tracking step at shift 11
is about e/2 LSB, so D is tens to thousands, and B_G is beyond G's range for every D_g of 2 or more.
``a_leak_drift_bound`` and ``a_leak_drift_bound_gain`` cannot fire there. In tracking the invariant is held by
the saturating clamp, which ``a_coef_saturates`` and ``a_tail_gain_saturates`` assert, and by the comparison
of g with the model's g in ``make test-top-leak``, which sees a tail gain that leaks too fast. The bound
assertions can fire in training and at small steps and short intervals, as in the example above and in
``ec_leak``.

Leakage in full-duplex tracking
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For full-duplex tracking we recommend ``EC_LEAK`` = 0x01000008, that is ``SHIFT`` = 8 with the reset
``INTERVAL`` of 256. Leakage pulls a coefficient toward zero at the rate λ = 2^-ℓ / N per adaptation cycle
(2^-(ℓ+12) / N for g), and LMS pulls it back toward its best value at a rate r. The two settle where the
coefficient has lost λ / (λ + r) of its best value. A tap in tracking has r = 2^-shift G (2/3), which is
3.3e-4 G at shift 11 (see `Loop delay and step range`_). The error of g reaches it through the FFE, whose
DC gain is small, and through the slicer wander loop, so g's r is much lower. At shift 11 with the
tracking offset +4, g's product lies between 2^-17 G and 2^-15 G (see `Tail gain`_), that is 4.7e-6 to
1.9e-5 at G = 0.61. Against the main-tap path that the step assumes, g's loop gain through the FFE is
0.0005 on ``len01_con2`` (4 kHz corner) and 0.08 at 400 kHz (Design review, DR-20). So r is 2.3e-9 to
9.3e-9 on ``len01_con2`` and about 160 times more at 400 kHz. These rates are computed from those figures,
not measured. A measurement would come from ``make test-top-leak``, which prints the RTL's g against the
model's at every snapshot.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - At ``EC_LEAK`` = 0x01000008
     - Taps
     - g
   * - Leak per visit
     - 2^-8
     - 2^-20
   * - λ per adaptation cycle
     - 1.9e-7
     - 4.6e-11
   * - Leak time constant
     - 5.3e6 symbols (80 ms)
     - 2.2e10 symbols (5.4 min)
   * - Restoring rate r in tracking (computed)
     - 3.3e-4 G
     - 2.3e-9 to 9.3e-9 at 4 kHz
   * - Settled loss λ / (λ + r)
     - 5.8e-4 / G (0.1 % at G = 0.61)
     - 0.5 % to 2 % at 4 kHz

A uniform loss b of the taps leaves the fraction b of the echo, so the setting keeps the taps' share of the
residual echo at -50.8 dB or below for every G from 0.2 up, more than 10 dB under the 40 dB ERLE target. Each
step of ℓ below 8 doubles λ. With ℓ = 4, the case of DR-20, a tap loses 1.5 % at G = 0.61, which caps the ERLE
near 36 dB (33 dB in ``ec_leak_track``), while g loses 7 % to 24 % at 4 kHz. g's loss costs less than it
seems, because the tail is 29 to 35 dB below the echo. A loss of 2 % leaves the tail's share at about -63 dB
of the echo or below, and a loss of 24 % at about -41 dB or below. Before g took its amount in G's LSBs it
leaked like a tap, and at ℓ = 4 it kept only about 7 % of its trained value.

Snapshot and readback
~~~~~~~~~~~~~~~~~~~~~

``snap_req`` in cycle c copies w_k(c) of all 80 taps and g(c) into the shadow at edge c+1, so the shadow
holds the values before that edge's update and force. ``read_data`` in cycle c+1 is shadow[``read_index``] as
it was in cycle c, sign-extended to 32 bits, with index 127 reading g's shadow and 0 for an index of 80 to
126. The shadow is not reset: the register bank treats the snapshot as invalid until the first request after
a reset. A snapshot request during reset is ignored.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case in one cycle
     - Result at the next edge
   * - force and update of the same tap, or of g
     - the force wins, the update of that coefficient is dropped, the others update
   * - force and the leak step of the same coefficient
     - the force wins; the next leak amount is 0
   * - force and ``restart``
     - the forced coefficient takes the force value, every other tap and g clear
   * - force of a tap and a slip shift
     - every tap shifts, then the forced index takes the force value
   * - force of g and a backward slip shift
     - tap 79 takes g's value from before the force (v_g), g takes the force value
   * - force of tap 79 and a backward slip shift
     - tap 79 takes the force value, and the slip correction uses it
   * - ``restart`` and update or leak
     - all taps and g clear, the leak state clears; U and the pipelines of T and Δg run on
   * - ``restart`` and a slip shift
     - all taps and g clear, the filter's partial sums are still realigned and the correction is still
       loaded (forward: from the tap before the clear; backward: 0 unless tap 79 is forced)
   * - ``snap_req`` and force or update
     - the shadow takes the values from before the edge, without the force or update
   * - ``snap_req`` and ``read_index``
     - ``read_data`` shows the old shadow, the new one from the next read on
   * - force while frozen, in HOLD, with the transmitter off or with K1 = 0
     - the force is applied
   * - a slip realignment and a slip the other way within 79 cycles
     - both corrections apply, see `Master slips`_

``restart`` clears only the coefficients and the leak state. The partial sums drain as for any coefficient
change, so after a restart in cycle c (and no update after it) the estimate is 0 from cycle c+81 on. The
tail term alone is 0 in the estimate from cycle c+4 on, since T[n] uses g(n-1).

Loop delay and step range
-------------------------

Taps
~~~~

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
(1 in training, G_z in tracking). That recursion is stable for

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
     - 11, 11, 11, 11 (1.43x below the bound at G = 32, p = 15, and 1.61x at p = 3)
     - 128, 256, 256, final

The time constant of a gear is about 1.5 x 2^shift / G symbols. G is far below its limit in practice. The
master on ``len07_con4`` runs at an AGC gain of about 622 with the main tap at 16384, so G is 0.61 and
shift 11 gives a time constant of about 5,000 symbols.

Tracking step
~~~~~~~~~~~~~

In the master every code step moves the sampled echo by about -30 dB of the echo on ``len07_con4`` (tap 1
moves by about 0.8 and tap 2 by about 1.2 ADC LSB per code, against an echo head of 45 to 50), so the
canceller must follow each step to keep 40 dB. That asks for the largest step the delay allows, and we keep
every tracking gear at shift 11, the smallest shift whose bound holds at the largest G. A fixed shift cannot
do better, because the step is not normalized to G and shift 10 would diverge at G = 32.

An earlier table ended at shift 16. At G = 0.61 that is a time constant of about 160,000 symbols, so in a
master drifting at 2 ppm the taps barely moved over the 17 codes to the first slip (tap 1 went from 44.6 to
45.4 where it should have reached 50), although every error cycle updated them. The misadjustment of
shift 11 is small: with 80 taps, E[s^2] = 2/3 and G = 0.61 it adds about 0.8 % of the slicer noise to the
residual echo, and it stays below 4 % up to G = 3.

Tail gain
~~~~~~~~~

A value of g that first shows in cycle t is in T of the sample t+1 (T[n] uses g(n-1)). Its error reaches the
unit LAT_err cycles after that sample and passes three pipeline registers, so the loop delay of g is

.. math::

   L_g = \mathrm{LAT\_err} + 5 = 8 \ (\mathrm{training}), \qquad 16 + p \ (\mathrm{tracking})

u changes over about 2^K1 samples, far slower than this delay, so the loop sees the present u as a constant
gain and is stable only while

.. math::

   2^{-\mathrm{shift}_g}\, G\, u^2 < 2 \sin\frac{\pi}{2\,(2 L_g - 1)}

for the present u. The power-of-two normalization keeps that product in a fixed range. O is the offset of
`Tail gain update`_, -3 for a training step and +4 for a tracking step. With 2^(E-1) <= \|u\| < 2^E and
shift_g >= ``loop.shift`` + max(2E, K1 - 1) + O,

.. math::

   2^{-\mathrm{shift}_g}\, G\, u^2 < 2^{-(\mathrm{loop.shift} + O)}\, G

whatever u is, that is 2^-(shift-3) in training (G = 1) and 2^-(shift+4) G in tracking. The floor of 2E
only lowers the product. The taps' own bound asks 2^-shift G < 1.5 x 2 sin(π / (2 (2 L_79 - 1))). In
tracking, any gear that keeps the taps stable keeps g's product below 1.5 / 16 of that bound, far inside
g's bound.
In training, g's bound is 7.3 times the taps', which leaves room for the offset of -3. The smallest shift the
taps allow there is 6, and it keeps g's product below 2^-3 = 0.125 against 0.209. The default training
gears start at shift 7 (below 0.0625).

.. list-table::
   :header-rows: 1
   :widths: 30 14 20 16 20

   * - Case
     - L_g
     - Bound for g
     - L_79
     - Largest product under the taps' bound
   * - Training (O = -3)
     - 8
     - 0.209
     - 83
     - 0.125 (shift 6)
   * - Tracking, p = 0
     - 16
     - 0.101
     - 91
     - 0.0016
   * - Tracking, p = 3
     - 19
     - 0.085
     - 94
     - 0.0016
   * - Tracking, p = 15
     - 31
     - 0.051
     - 106
     - 0.0014

Training at shift 6 has the least margin (1.67x), and tracking keeps at least 36x. Wherever neither the pole
nor the floor caps the step, the product lies between 2^-(shift+2+O) G and 2^-(shift+O) G. A tap at the
same gear has 2^-shift G (2/3), so in training g converges 3 to 12 times faster than a tap, and in tracking
11 to 43 times slower, whatever the corner. At G = 0.61 and shift 11 the tracking time constant of g is
5e4 to 2e5 symbols, about 1e5 in the middle.

The error bound scales each error by a factor between 0 and 1, so it can only lower the product of a
step. With a factor that changes from step to step the bound above is no proof, so we ran the delayed loop
of g alone in the NumPy model at the fastest step allowed, training at shift 6 with L_g = 8, at the 4, 60
and 400 kHz corners. The level was started low so that the bound was active, g started at 33 times its
target, and a 100-symbol burst of 50 times the noise came after 20,000 symbols. In all three runs g settled
at its target within the 60,000 symbols and stayed within its noise afterwards. The same runs in tracking
at shift 11, G = 32 and L_g = 31 settled as well, both with the offset +4 and with the offset 1 of the
earlier rule.

The second term caps the step from the pole. The regressor power is E[u^2] = (2/3) / (1 - a^2), about 910
symbols^2 at the 4 kHz corner, and shift_g >= K1 + 3 keeps μ (2/3) <= 0.1 (1 - a^2) for the worst pole of a
given K1. It binds only while \|u\| is small, where the normalized step would be large.

In training, g adapts on the same residual as the front end's training wander correction, and a wander
loop far above the coupling corner takes the slow error that g needs. The front end therefore keeps the
training wander shift at K1 - 2 or above while the tail section is on, which puts its corner
within a few times the coupling corner (Front end, Training wander and the echo tail section). With the
wander floor, and with g's error bound and step floor below, the taps and tail of ``make test-top-erle``
came within -44.7 to -58.6 dB of the applied echo on all 16 nominal cases, against -19.7 dB at worst
without it. K1 = 0 leaves the wander loop as it was.

Why g's step is regularized and its error bounded
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the master, the far end starts about 30 symbols before the sequencer sees it and ends echo training.
In those symbols the training residual carries the far-end signal, with errors up to about 900 SAMPLE,
while \|u\| may be only a few symbols. A step normalized to the present u alone is then very large. On
``len07_con4`` (K1 = 7) g went from -0.008 to +0.199 in 6 symbols against a best of about -0.148, and
tracking had to undo it. The error bound stops this. β stays near 4 times the training residual's mean
(at least 8 SAMPLE) and can grow only by 3/256 per error, so over the 30 symbols the far end enters g's
product at a few SAMPLE instead of hundreds. The taps keep the full error, but their step is 2^-13 and
does not depend on u.

The floor of 2E deals with the other half of the problem. A step normalized to a small \|u\| scales every
error by about 1 / \|u\|, so g's steps at small \|u\| carry most of its noise. We ran g's loop alone in the
NumPy model with the master's figures on ``len07_con4`` (slicer error 12 Z rms, G = 0.61, K1 = 7, p = 3).
The spread of g (in ADC LSB per symbol of u, the unit of the testbench's figures) was 0.029 with the old
rule and 0.010 with the floor, against a best of about -0.15. With 2,000 of every 20,000 symbols at 5
times the noise, as after a slip, g strayed up to 0.32 from its best with the old rule and 0.074 with the
floor. The old rule's figure is about what ``drift-revolutions`` showed across its slips (-0.503 to
+0.051). Both rules were run here with the tracking offset 1.

The tracking step of g is 2^-4 of the normalized one. With the bound, the floor and a tracking offset of 0
(half the earlier step), ``drift-crossing`` still took g from -0.157 at the end of echo training to -0.25
within 50,000 symbols of tracking, at a steady rate for 6,000 symbols at a time and with no slip in between.
That comes from a slow part of the slicer error, which the product with u does not average out within a
time constant of about 10,000 symbols. With the offset +4 the time constant is about 1e5 symbols at
G = 0.61, and a slow error moves g 16 times less. g has no reason to move fast in tracking. The tail of
the echo hardly changes with the sampling phase, and echo training leaves g close to its best now that the
far end's start cannot throw it off. The slow step does not remove the drift, though. In ``drift-wander``
g still ended at -0.113 after 2e5 symbols of tracking against a best of -0.149, which costs 1.6 dB of
ERLE there (42.1 against 43.7 dB).

In the NumPy model's echo training (``train_echo``, 1.2e5 to 2.07e5 symbols) on six profiles, the floor
and the bound left the ERLE within 1.3 dB of the old rule (50.6 to 62.4 dB) and the taps and tail within
1.2 dB (-47.1 to -68.0 dB against the applied echo). With a far end of 225 LSB on the last 30 symbols of
the same runs, g moved by at most 0.0008 with the bound, against up to 0.35 with the old rule:

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Profile (K1)
     - g trained
     - g after the far end, old rule
     - g after the far end, new rule
   * - len07_con4 (7)
     - -0.153
     - -0.226
     - -0.154
   * - len15_con4 (5)
     - -0.870
     - -1.201
     - -0.871
   * - len01_con2 (11)
     - -0.0048
     - +0.0225
     - -0.0046
   * - len12_con2 (10)
     - -0.109
     - -0.086
     - -0.109

These g values are in LSB per symbol, as the model reports them, and the far end is random ternary
symbols added to the echo.

Master slips
------------

In the master, ``pi_code`` sets the ADC sampling instant inside the symbol, so the echo seen in the samples
depends only on the wrapped code. At a forward wrap (127 to 0) the sampled echo moves one tap toward the tail,
at a backward wrap (0 to 127) one tap toward the head. The bulk delay stays fixed, the taps and the partial
sums in flight move by one tap, and the tail section runs on unchanged. In the slave, and in the master
without ``role_master``, slips change nothing.

``timing.slip_fwd`` or ``slip_bwd`` in cycle t0, with ``role_master`` in that cycle, marks the sample taken
in cycle t0, which is on ``adc_data`` in cycle m0 = t0 + ``LAT_AFE_NOMINAL``. The unit delays the pulse by
``LAT_AFE_NOMINAL`` + ``LAT_FE_ECHO`` - 2 = 2 clocks and realigns in cycle R = m0. Both slips in one cycle
cancel. A forward slip costs no estimate; the front end drops the repeated sample, but the echo canceller
runs every clock regardless.

Slips can come in quick succession. The code sequence 1, 0, 127, 0, 127 is allowed and gives a backward, a
forward and a backward slip in three consecutive clocks. Forced walks give such sequences within a few
clocks, and the timing loop can dither across the wrap wherever the wrap hysteresis does not act. The code
slew only ensures that ``pi_code`` needs 127 steps from one wrap to the next wrap in the same direction.
Two slips in one direction less than 128 cycles apart therefore always have a slip the other way between
them, so slips closer than 128 cycles alternate in direction. A partial sum lives at most 81 cycles (80, and
one more for each forward realignment it goes through, of which there can be only one without a backward one
between), and within its life the tap frame takes at most two positions one tap apart. The correction below
relies on this and on nothing else about the sequence, so it holds for chains of up to 128 taps only.

Chain and taps
~~~~~~~~~~~~~~

In the realignment cycle R the chain registers load the sum of a neighbouring stage, so no stage needs a
third operand:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Slip
     - Loads at edge R+1
   * - forward
     - P_k(R+1) = S_(k-1)(R) for k = 1 to 79 (the sum the stage below formed, which already holds tap k-1's
       term for the symbol of cycle R); the estimate stage is unchanged
   * - backward
     - P_k(R+1) = S_(k+1)(R) for k = 1 to 78 and P_79(R+1) = 8 (the sum the stage above formed; the new last
       tap starts empty)

and the coefficients shift at the same edge (step 4): forward, tap 0 takes 0 and tap 79's old value leaves
the filter; backward, tap 79 takes g exactly, because the tail's first term sits at lag 80, which becomes lag
79. At the head the zero is exact, because the bulk delay leaves one tap of margin ahead of the echo.

A forward realignment leaves each stage with one term more than it holds without a slip, and a backward one
with one term fewer. P_k therefore holds 80 - k + e terms, where e is the number of forward less backward
realignments since its sum was made (-1, 0 or +1 for alternating slips). P_1 then holds at most 80 terms,
which its 25 bits take with the rounding constant.

With the default bulk delay of 2, and a transmitter that launches the symbol of cycle t at edge t+1 with a
2-cycle AFE, the echo head is at lag 3 (tap 1) for codes near 127 and at lag 4 (tap 2) for codes near 0, so
tap 0 is the margin and every wrap keeps the head inside the filter.

Output correction
~~~~~~~~~~~~~~~~~

The realignment leaves one wrong term in the partial sums of the 79 samples R to R+78. After a forward slip
each still holds the old tap 79 at lag 80, which has left the filter. After a backward slip each lacks the
new tap 79 at lag 79, which the stage above had not yet added.

Call the two positions of the tap frame within a sum's life the lower and the upper frame (a forward slip
goes from the lower to the upper one). Every wrong term that slips leave in a sum falls on the same symbol,
the one at lag 79 in the lower frame and at lag 80 in the upper one. On that symbol the sum holds the tap 79
it was made with if it was made in the lower frame, and nothing if it was made in the upper frame. At the
output it needs the present tap 79 if it leaves in the lower frame, and nothing otherwise. We call a sum
moved when it leaves in the other frame than it was made in. For example, after a forward slip at R1 and a
backward slip at R2 = R1 + 5, the sums of samples R2 to R1+78 are back in their own (lower) frame and are not
moved, but they still hold the tap 79 from before R1 where the new tap 79 (g) belongs.

The unit keeps a parity π that every realignment flips, and a parity bit t_k for each stage that moves with
its partial sum: t_k takes t_(k+1) in a cycle without a slip, keeps its value at a forward realignment and
takes t_(k+2) at a backward one, where t_80 and t_81 read as π before the flip. A sum is moved when t_1(c)
differs from π(c). The unit also keeps the direction of the last realignment, two coefficients q_F and q_B
and two head windows, each a count n and a coefficient q in the chain format. A head window covers the sums
in flight at the forward slip that opened it, and its count is the number of its estimates still to leave.
The first window (n_1, q_1) is the older one, and the second (n_2, q_2) is open only while the first is. At
every edge c+1:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Cycle c
     - Loads
   * - forward realignment
     - q_F = ρ(w_79(c)). If n_1(c) = 0, also n_1 = 79 and q_1 = ρ(w_79(c)), which opens the first window.
       Otherwise, if J(c) = 1, n_2 = 79 and q_2 = ρ(w_79(c)), which opens or renews the second window.
       Counts that are not loaded hold.
   * - backward realignment
     - q_B = ρ(w_79(c+1)) (the new tap 79, which is g or a force), and the windows count down with
       d(n) = max(n - 2, 0)
   * - neither
     - the windows count down with d(n) = max(n - 1, 0)

When the windows count down and d(n_1(c)) = 0, the second window takes the place of the first: n_1 =
d(n_2(c)), q_1 = q_2(c) and n_2 = 0. Otherwise n_1 = d(n_1(c)) and n_2 = d(n_2(c)). J(c+1) = E(c) after a
forward realignment and J(c+1) = J(c) or E(c) otherwise, where E(c) is high in a cycle with ``force_valid``
(any index), ``restart`` or a leak step. With m = [t_1(c) ≠ π(c)] and h = [n_1(c) > 0] the correction of
the sample c-1 is

.. list-table::
   :header-rows: 1
   :widths: 22 14 14 50

   * - Last realignment
     - m
     - h
     - X(c), in 1/16 SAMPLE
   * - forward
     - 1
     - 1
     - -q_1 b[c-80]
   * - forward
     - 1
     - 0
     - -q_F b[c-80]
   * - backward
     - 1
     - either
     - +q_B b[c-79]
   * - backward
     - 0
     - 1
     - (q_B - q_1) b[c-79]

and X(c) = 0 otherwise. Here b[c - l] is entry l of the symbol history, which for the sample n = c-1 of the
output stage is s[n - B - l]. Reset clears π, every t_k, both windows, J, q_F and q_B, and sets the last
direction to backward. After a single slip this gives -ρ(old tap 79) at lag 80 (forward) or
+ρ(new tap 79) at lag 79 (backward) for the estimates of samples R to R+78, and nothing after them.

The sums that leave after the first window were made in the lower frame after a backward slip, so they
hold the g that it brought in, which q_F and q_B also give. A force, restart or leak step can change tap
79 or g, and then the sums made after it hold another value than the sums before it. J records that, and the
next forward slip opens the second window with tap 79 as that slip sees it, which is what the later sums
hold. The first window keeps its own value, so the oldest sums, which may hold a tap 79 from before the
whole run of slips, still leave with it. For example, take a forward slip in cycle R1, a backward slip in
R1 + 2, a write of tap 5 in R1 + 3 and a forward slip in R1 + 6. The sums made before R1 leave with q_1 =
ρ(w_79(R1)), and those made from R1 + 2 on leave with q_2 = ρ(w_79(R1 + 6)), which is the g that the
backward slip brought in. A cycle with E high that changed neither tap 79 nor g opens or renews the second
window all the same. When no event since the window opened changed tap 79 or g, that costs nothing,
because the window then takes the value its sums hold. After one that did, a renewal gives the older sums
of the window the value after the change, which the bound below allows. Take a force of tap 79 between the
second and third of four alternating slips F, B, F, B, then a leak step that changes nothing and a fifth
slip F. The fifth slip renews the second window with g. The sums made between the second slip and the
force hold g and are exact, and the sums made after the force hold the forced value and are off by the
force's change.

The estimate of sample n (``echo.estimate`` in cycle n+2) is exact, that is equal to the direct form above
with the taps after every realignment in cycles up to n, when the sum of sample n saw no change of the
coefficients, that is when the taps and g in cycles n - 79 to n + 1 differ only by the slip shifts. A force,
restart or leak step that leaves a coefficient at the value it held is no change. This holds for every
sequence of slips that the code slew allows, with ``role_master`` set throughout, whatever came before cycle
n - 80. For a single slip, or one slip each way, a force of tap 79 in the cycle of a backward realignment
also gives the exact estimate, because q_B takes the forced value.

A force, restart or leak step leaves the sums in flight at it with the coefficients from before it, as in
any transposed filter. On the slip symbol the slip correction adds no more than the change of tap 79 or g
that the event made. After a single event the sums in flight at it take tap 79 either as it was before the
event or as it is after, and every sum made after it is exact. Several events within 160 cycles can renew
the second window while it still holds sums from before the last event, and those then take the value
after it. The estimate of sample n is then off on the slip symbol by at most the sum of the magnitudes of
the changes that forces, restarts and leak steps made to ρ(w_79) and ρ(g) from cycle n - 160 to cycle n.

While the taps adapt, each partial sum holds ρ(w_79) from the cycle its tap-79 term was added, while the
correction uses the value captured at a slip, so the 79 estimates differ from the transposed-time form by the
change of tap 79 over at most 80 cycles. An update does not open a head window. The regressor windows are not
realigned: the 3 updates in training (11 + p in tracking) whose error samples were taken before the slip go
to the shifted tap positions.

Quantization
------------

The estimate keeps every term at 1/16 SAMPLE until the final rounding. The rounding of each tap to the chain
and of u for the product add noise that the chain's quantization budget counts together (white, uniform
errors; powers in SAMPLE^2):

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Source
     - Power
     - Value
   * - 80 taps rounded to 1/16 SAMPLE, E[s^2] = 2/3
     - 80 x (2/3) x 2^-8 / 12
     - 0.0174
   * - T rounded to 1/16 SAMPLE
     - 2^-8 / 12
     - 0.0003
   * - u rounded to 4 fraction bits, and the recursion's own rounding (2^-12 per step, gain 1 / (1 - a^2))
     - g^2 x (2^-8 / 12 + 2^-24 x 2^(K1+1) / 3)
     - 0.0007 g^2 at K1 = 12

At the profiles' corners the tail power g^2 E[u^2] is 29 to 35 dB below the echo and E[u^2] is 9 to 910, so g^2
is below 1.4e-4 of the echo power and the tail's share of the noise is under -70 dB of the echo. The sum, about 0.018 SAMPLE^2, is 50 dB
below an echo of 13 SAMPLE rms (3.4 ADC LSB), so for every echo above that the chain and the tail stay at
least 10 dB below the 40 dB ERLE floor. The final rounding to whole SAMPLE units (1/12 SAMPLE^2) is part of
the estimate's format, as before.

Checker
-------

``dfy_echo_canceller_chk``, bound by ``dfy_echo_canceller_bind.sv``, asserts:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Meaning
   * - ``a_coef_saturates``, ``a_tail_gain_saturates``
     - on every tap and on G without force, restart or shift, the next value equals the wide sum (w + r Δ,
       G + Δg or the leak) clamped to its range, so no coefficient wraps
   * - ``a_tail_gain_visible``
     - g is the top 24 bits of G
   * - ``a_sat_event``
     - ``sat_event`` is high exactly in the cycle after a clock in which a coefficient loaded a clamped sum
       or a clamped force, or the estimate saturated
   * - ``a_tail_state_matches``
     - U equals the checker's own recursion, written from the magnitudes; after a change of the bulk delay
       the checker takes the unit's state again for 84 cycles
   * - ``a_tail_state_bounded``
     - \|U\| <= 2^(K1+13) + 4096 once the pole has been constant for 2^17 cycles, and <= 2^28 + 4096 at any
       time, so u never wraps
   * - ``a_tail_off_clears_state``, ``a_tail_off_keeps_gain``
     - with K1 = 0, U is 0 in the next cycle and g neither updates nor leaks
   * - ``a_tail_term``
     - T equals the rounded, clamped product of g two cycles earlier and the checker's rounded state
   * - ``a_partial_sum_bounded``
     - \|P_k - 8\| <= (80 - k + e) 2^17 for every stage, with e the checker's own count of forward less
       backward realignments since the stage's sum was made (see `Chain and taps`_), so no partial sum wraps
   * - ``a_estimate_direct_form``
     - when no force, restart or leak step came in cycles n - 79 to n and the taps (apart from slip
       shifts) and g of cycles n - 79 to n + 1 are the same, the estimate of sample n equals the direct
       form of the rounded taps plus T over the checker's own symbol history, with the ``LAT_FE_ECHO``
       alignment, which also checks the slip realignment and the output correction. The samples after an
       event that changed nothing, which `Output correction`_ also counts as exact, are left to the unit
       tests
   * - ``a_correction_terms``
     - the correction equals the checker's own copy of the rule in `Output correction`_, with its own
       parity bits per stage and both head windows
   * - ``a_regressor_aligned``
     - every regressor used in a tap update equals s[m - B - k] for the error's sample, with m from
       ``LAT_FE_RESIDUAL`` in training and, in tracking, from the cycle of the error that came p valid errors
       earlier, whenever at most one bubble lies in between
   * - ``a_tail_regressor_aligned``
     - every u_r used in an update of g equals the checker's rounded tail state of the same error sample
   * - ``a_tap_step``
     - Δ equals e 2^(10-s) of the cycle before, rounded with a tie away from zero
   * - ``a_tail_step``
     - Δg equals the rounded, clamped E_1 M_1 2^-shift_g, with shift_g from ``loop.shift``, K1 and the mode of
       the error's cycle and E from M_1, floored at K1 - 1
   * - ``a_tail_error_bounded``
     - E_1 equals the error of the cycle before, clamped to β from the checker's own level of the bounded
       errors
   * - ``a_force_wins``, ``a_force_gain_wins``
     - a force to tap i or to g shows in the next cycle, whatever else happened
   * - ``a_freeze_keeps_state``, ``a_tx_off_keeps_taps``, ``a_no_update_when_off``, ``a_gain_gated``
     - freeze, HOLD or a silent transmitter leave every tap and g unchanged and raise no update or leak step
   * - ``a_restart_clears``, ``a_restart_clears_gain``, ``a_slip_shifts_taps``
     - restart clears the taps and g that are not forced; a slip shift without update, leak or force moves
       every tap by one, and a backward one loads tap 79 from g
   * - ``a_slip_timing``, ``a_slip_from_master``, ``a_slips_exclusive``, ``a_shift_one_way``
     - a master slip shifts exactly 2 cycles later and only a master slip shifts
   * - ``a_leak_drift_bound``, ``a_leak_drift_bound_gain``
     - in a leak stretch, from its first leak step in the stretch on, every tap stays within
       max(B, \|w_k(t_k)\|) and G within max(B_G, \|G(t_80)\|) (see `Drift bound under leakage`_), with D
       and D_g the checker's own maxima of the steps it has seen in the stretch
   * - ``a_leak_only_when_enabled``, ``a_readback``, ``a_tx_illegal``
     - leak steps only with ℓ > 0; ``read_data`` against the checker's own shadow, g included; the
       illegal-code flag

Verification
------------

The unit testbench (``dv/ec``, ``make test-ec``) drives the five interfaces directly, runs a cycle-level model
written from this document next to the unit and compares ``estimate``, ``read_data``, ``sat_event`` and
``tx_illegal`` in every cycle. The checker is bound in every run. Each test runs from random initial state
(``+verilator+rand+reset+2``) with seed 7, except ``ec_slip_random``, which runs once for each of the
seeds 1 to 4. All 18 unit tests pass on this version.

.. list-table::
   :header-rows: 1
   :widths: 16 52 32

   * - Test
     - What it does
     - Result
   * - ``ec_train``
     - known echo (head at lag 3, reflections, slow tail), noise 0.5 SAMPLE rms, 0.5 % illegal codes, the
       default training gears, tail section off
     - ERLE 65.8 dB, tap error -69.7 dB, all 32 illegal codes flagged
   * - ``ec_track``
     - DR-6: tracking gear 0 (shift 11) at G_z = 32.0 and p = 15 from zero taps, with a bubble in the error
       stream about every 160 samples (at least 128 apart); then on at the smallest allowed shift, also 11;
       then the training top gear
     - ERLE 55.5, 52.2 and 65.3 dB, no saturation, every tracking error paired with its own sample
   * - ``ec_slip``
     - DR-4: 64 master slips in random directions (one direction at least 128 cycles apart, opposite ones 1 to
       150 cycles apart, back-to-back pairs) and 6 slave slips on random static taps at bulk delays 2, 0 and
       31; then 8 slips while adapting with an echo that moves with the slips
     - estimate equal to the direct form with shifted taps in 19167 samples; ERLE 66.5 to 67.0 dB after
       every slip
   * - ``ec_leak``
     - zero error with ℓ = 3 on taps up to 2^22 and g at -1734433, tail section at 150 kHz; random error
       (shift 8, ±127) with ℓ = 4
     - every tap decays monotonically to 0..7, g to -1725300 after 173 visits as the rule gives; peak 25k
       against B = 658,384, no growth
   * - ``ec_freeze``
     - freeze for 4000 cycles and HOLD for 3000 cycles during training, tail section at 150 kHz, leakage on;
       then DR-29 with zero error at ℓ = 8 and an interval of 256: a freeze that starts at a zero count, a
       force of the tap under the pointer 20 cycles in, and the release 2, 0 or 5 cycles after the force, or
       a force of word 100 in the last frozen cycle
     - taps and g unchanged, ERLE 46.0 dB after release; the first leak step after the release takes
       w_forced >> 8 from the forced tap, and nothing where a force came in the last frozen cycle
   * - ``ec_tx_off``
     - DR-8: 30000 cycles with the transmitter off, random error, leakage every cycle, tail section at
       150 kHz
     - taps and g unchanged; all 80 taps and g move again after the transmitter resumes
   * - ``ec_force``
     - 40 tap forces during updates and leakage (in-range, out-of-range and random 32-bit words), force with
       restart, force in the cycle of each slip shift, force of g in the cycle of a backward shift, g forced
       beyond both ends of its range, restart in both realignment cycles, index beyond the taps, saturation at
       shift 0; one update that overflows a single tap, alone and with a force of that tap, a restart, a slip
       that moves it out or keeps it, or a force of word 100 in the same cycle
     - force wins in every case, tap 79 takes g from before its force; 1999 saturation events, none wrapped;
       ``sat_event`` only where a clamped value is loaded (11 cases)
   * - ``ec_snapshot``
     - snapshot in the cycle of a force (10 taps and g), snapshots during adaptation, reads of words 90 and 126
     - shadow holds the value before the force; words 80 to 126 read 0
   * - ``ec_reset``
     - reset in mid-traffic with a force, a snapshot and a read in the first cycle after it; restart; tail
       section at 150 kHz with g forced before each
     - state cleared, g 0 after reset and after restart, first-cycle requests taken, estimate 0 within 81
       cycles of the restart
   * - ``ec_slip_overlap``
     - a forward slip followed by a backward one 2, 5 and 40 cycles later and the reverse, on random static
       taps and g, tail section off, at 150 kHz and at 4 kHz
     - 3 x 1086 estimates equal to the direct form with the shifted taps, g and the tail term
   * - ``ec_slip_walk``
     - master code walks near the wrap at one step per clock, on HOLD with random ternary symbols: targets
       within two codes of the wrap with pauses of 0 to 10 cycles (alternating slips 1 to 12 cycles apart),
       and one target in ten far from it (single slips). Taps forced within ±3000 and g within ±2,000,000
       at bulk delays 2 and 0, g within ±100,000 with the tail section at 150 kHz at bulk delay 31, taps 78
       and 79 and g at 0x7FFFFF, and a walk with 165 forces of taps 76 to 79 and g in its pauses
     - every estimate equal to the direct form with the shifted taps (22028, 22704, 22217 and 8193
       estimates, about 720, 690, 680 and 280 slips, every gap from 1 to 12 cycles); with forces, 14353
       estimates and the 10743 of the sums in flight at a force checked by the checker's direct form
   * - ``ec_tail``
     - echo with a one-pole high-pass tail at 4 kHz and at 400 kHz, 30 dB below the main echo past the 80
       taps; the default training gears with the taps alone, then again with ``EC_TAIL`` from the corner,
       measured over 65536 samples of the final gear
     - ERLE 28.9 dB with the taps alone and 62.1 dB with the tail section at 4 kHz, 32.6 and 60.8 dB at
       400 kHz (target 40 dB); mean g within 1.2 % and 0.0 % of the best gain for the register's pole; g
       never reaches its accumulator limit (peak 4464 and 101410)
   * - ``ec_tail_decay``
     - u driven to +2600 symbols (4 kHz) and -28 symbols (400 kHz) by constant symbols, then the transmitter
       off; g raised to 2^21 before u reaches 0, so any remainder shows in the estimate
     - u exactly 0 after 23187 and 342 cycles, every estimate equal to the direct form, and to the taps alone
       for the 89 and 86 cycles after the transmitter resumes
   * - ``ec_tail_outlier``
     - tail at 60 kHz trained through the default gears, then 8 times a far end of 600 SAMPLE (random
       ternary) on the residual for 32 cycles at the last gear, each starting while \|u\| is below 3 symbols;
       then the residual noise raised from 0.5 to 24 SAMPLE rms with g forced to 0
     - g moves by at most 2 LSB over a burst (best g -3138, at most 7 LSB over the same span in quiet
       training; pass limit 2 % of the best plus the quiet move). The previous rule moved it by up to 1313
       LSB. The bound reaches 88.8 SAMPLE within 2048 cycles of the rise (pass limit 48) and mean g returns
       to within 0.7 % of the best
   * - ``ec_track_slip``
     - master tracking (shift 12, G_z = 4, p = 3 and 15) with the tail section at 150 kHz and leakage, 24 slips
       per run in opposite pairs 2, 5 and 40 cycles apart, with their bubbles; a snapshot and one coefficient
       read (all 81 in turn) every cycle
     - every tracking error paired with its own sample (5790 per run), every tracking regressor the symbol of
       that sample, every word read equal to the model; ERLE 49.3 and 49.0 dB
   * - ``ec_leak_track``
     - DR-20: echo with a one-pole tail at 4 kHz and at 400 kHz, trained through the default gears with
       the tail section; then tracking at shift 11 (G_z = 0.61, slicer noise 8 Z rms, p = 3) for 160,000
       cycles at ``EC_LEAK`` = 0x01000008 and again at 0x01000004. Every tap and G is checked against B and
       B_G in every cycle after the first rotation, with D and D_g from the model's steps. g is judged by
       its mean over the last 120,000 cycles against its mean at the end of training. Its error here is
       the residual times G_z, so g restores much faster than through the FFE at the top level.
     - mean g -0.01 % (4 kHz) and -0.25 % (400 kHz) from its trained value at 0x01000008, -0.26 % and
       -0.68 % at 0x01000004 (pass limit 5 %). ERLE 53.2 and 53.9 dB at 0x01000008, 32.9 and 33.0 dB at
       0x01000004, where the taps' own leakage limits it. Largest tap 716k, B 9.0e7 and up; largest
       \|G\| 3.1e7, B_G 2.2e12 and up. The same test on the model alone (``+model_only``) with g leaking
       like a tap gives g -22 % at 0x01000004 and fails
   * - ``ec_slip_random``
     - constrained-random code walks on HOLD with random ternary symbols. The code moves by -1, 0 or +1 per
       clock in episodes: random steps within 1 to 8 codes of the wrap, runs of 2 to 40 slips one or two
       clocks apart, whole turns (two crossings in one direction 128 or more clocks apart), trips out to 9
       to 63 codes and back, drifts at a steady rate and pauses. The slips are the crossings as the timing
       unit reports them. Taps within ±3000 or ±2^17 and g are forced anew every 300 to 1500 cycles of
       walk. Master with the tail off at bulk delay 2 (g within ±2,000,000, taps 78, 79 and g at full scale
       in one segment in four), at 150 kHz at bulk delay 31 (±100,000) and at 4 kHz at bulk delay 0
       (±8192). Then the slave at 150 kHz, where the timing unit reports no slip, with every crossing
       driven on ``slip_fwd`` and ``slip_bwd`` all the same. 6000 cycles of walk per run, and 60,000 in
       ``make test-ec-long``
     - every estimate equal to the direct form with the shifted taps (master) or the forced taps (slave),
       and every snapshot at the end of a segment equal to them. Over the four seeds 73,056 master
       estimates with 5,662 slips (4,161 of them 1 or 2 cycles after the one before, 121 whole turns) and
       24,352 slave estimates over 2,184 crossings. Each run spent 56 to 78 % of its walk within 8 codes
       of the wrap. ``test-ec-long``: 721,056 and 240,352 estimates, 59,743 slips
   * - ``ec_slip_event``
     - master with the tail section off, random ternary symbols, runs of 2 to 12 alternating slips 1 to 8
       cycles apart (most of them forward, backward, forward) with pauses of 0 to 160 cycles. A force falls
       between the realignments of the second and third slip, more at random, to tap 79, tap 78, g, any
       tap or an index of 80 to 126. On HOLD with taps within ±3000 and g within ±2,000,000 every force
       writes the value the coefficient is about to hold. Then the same walks in TRAIN with a zero tap
       step (zero error, or ±2000 at shift 31) and leakage at ℓ = 14 every cycle and ℓ = 20 every third
       cycle, with taps 78, 79 and others large enough for a leak visit to move them by 2 or 3 LSB, and
       forces that change tap 79 by up to 640 LSB, g by up to 4096 LSB or another tap by up to 3000 LSB.
       Each estimate is checked against the direct form of the taps of cycle n + 1, within the changes of
       ρ of every coefficient in cycles n - 79 to n + 1 plus those of ρ(w_79) and ρ(g) in cycles n - 159
       to n + 1
     - on HOLD 30,351 estimates equal to the direct form, 28,321 of them with a force in cycles n - 80 to
       n, over 588 forward and 495 backward slips and 1,428 forces. With changes 20,345 and 20,195
       estimates within the bound (largest bound 481/16 SAMPLE, largest difference 9 and 10 SAMPLE), 192
       and 1,089 of them exact

The top-level echo tests ran with the checkers bound and no assertion fired. The figures are for the step
of g normalized to the present u and the 36-bit G, with the previous version's in parentheses. The
len05_con2 echo run and the two erle-slave runs were repeated with the training offset 3 of g's step, the
others are from the offset 1 in both modes:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Run
     - Result
   * - ``make test-top-echo``, len15_con3 (400 kHz corner)
     - ERLE 50.7 dB (50.2 dB)
   * - ``make test-top-echo``, len05_con2 (20 kHz corner)
     - ERLE 41.1 dB (41.5 dB, and 38.0 dB with the offset 1 in training), target 40 dB
   * - ``make test-top-corner``, echo_taps len10_con3 (150 kHz corner)
     - ERLE 45.1 dB (44.2 dB), 80-tap error -63.5 dB against the applied lags, taps and tail -52.2 dB
       against the whole applied echo in the model (-40.4 dB)
   * - ``make test-top-corner``, echo_taps len15_con4 (300 kHz corner)
     - ERLE 52.7 dB (51.8 dB), 80-tap error -63.3 dB, taps and tail -61.8 dB (-51.2 dB)
   * - ``make test-top-corner``, wander runs and ADC clipping
     - pass
   * - erle-slave-len01_con2 (4 kHz corner)
     - ERLE 38.2 dB (29.3 dB, and 38.4 dB with the offset 1), target 40 dB, 80 taps -37.6 dB, taps and tail
       -19.7 dB in the model. With the training wander floor: ERLE 46.2 dB at the echo subtraction (39.2 dB
       on the slicer input, where the AGC output rounding limits it to 39.9 dB), 80 taps -52.3 dB, taps and
       tail -50.3 dB
   * - erle-slave-len12_con2 (8 kHz corner)
     - ERLE 47.2 dB (4.3 dB, and 45.2 dB with the offset 1), 80 taps -58.7 dB, taps and tail -29.4 dB in the
       model against -35 dB. With the training wander floor: ERLE 49.7 dB, 80 taps -55.2 dB, taps and tail
       -50.8 dB
   * - ``make test-top-regs``
     - pass, with ``EC_TAIL`` in the read and write table (reset 0, bits 0x00011F0F)

With g's error bound, the floor of 2E and the tracking offset +4, we ran the runs below with the checkers
bound. No assertion fired. The previous version's figures are in parentheses, and the best tail gain is
the least-squares one for the snapshot taps over the test's measurement window. Tail gains are in ADC LSB
per symbol of u.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Run
     - Result
   * - ``make test-top-erle`` (20 cases)
     - ERLE 41.4 to 52.6 dB on 15 of the 16 nominal cases and 39.2 dB on erle-slave-len01_con2 (39.2 dB),
       44.8 to 51.7 dB on the four cases 20 % off the corner; taps and tail -44.7 to -58.6 dB (-43.9 to
       -54.2 dB) against the applied echo on the nominal cases and -43.7 to -52.6 dB on the others
   * - ``holdover-p1``, ``holdover-m1``
     - ERLE 42.3 and 42.4 dB (34.4 and 33.9 dB), g -0.162 in both (-0.277 and -0.288), best g -0.148
       (42.6 dB)
   * - ``drift-wander``
     - ERLE 42.1 dB (37.6 dB), g -0.113 (-0.241), best g -0.149 (43.7 dB)
   * - ``drift-crossing``
     - ERLE 38.4 and 35.4 dB after the two slips (38.2 and 23.9 dB), g -0.165 after both (-0.482 after the
       second), best g after the second slip -0.147 (35.4 dB)
   * - ``drift-revolutions`` (``make accept``)
     - ERLE 34.5 to 40.6 dB after the eight slips (25.7 to 39.1 dB), g -0.179 to -0.170 (-0.503 to +0.051)

After g's leak amount moved to G's LSBs, the 27 runs of ``make test-top-echo``, ``test-top-erle`` and
``test-top-corner`` passed with the checkers bound, the drift bound assertions included (ERLE 46.1 to
57.6 dB at the echo subtraction in ``test-top-erle``). They run with leakage off, as after reset, where no
leak step happens and the change cannot show. With leakage on at the full-duplex setting, the four runs
of ``make test-top-leak`` keep g within 0.6 to 7.3 LSB of the model's g over 1e5 symbols, inside each case's
limit. Three of them miss the ERLE target (39.2, 36.4 and 27.3 dB) with leakage off as well, which the known
issues explain.

Implementation
--------------

``make synth`` maps the canceller at full size (80 taps) to 67,382 cells and 7,455 flops, 842 cells per tap
with the tail section against a budget of 740 (README, Measured results, and known issues, Area). The
cells go to the modules roughly as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Contents
   * - ``dfy_ec_coef_bank``
     - 80 accumulators with update, clamp, shift, restart and force (about 370 cells per tap), the snapshot
       shadow and readback (about 57 per tap), leak pointer and shared leak shifter. About half the unit.
   * - ``dfy_ec_chain``
     - 79 stages of 25 bits with the rounding folded into the carry, the realignment multiplexers and the
       output stage (about 266 cells per stage)
   * - ``dfy_ec_tail``
     - recursion, the two Booth multipliers, the 28-entry delay line of u_r, the step shift from the bit
       length of u_r, the error bound of g, the step scaling and the 36-bit G
   * - ``dfy_ec_correction``
     - the 79 parity bits with their three-way selects, four coefficient registers and the counts of the
       two head windows, and two ternary terms with one subtraction ahead of the output adder
   * - ``dfy_echo_canceller`` itself
     - symbol history, tracking window, bubble record, error scaling, leak timer, slip delay, force clamp

The new tap 79 of a backward slip, ρ(w_79(c+1)), is g's next value or a force of the last tap, and g's
next value comes out of the update adder and clamp of g only late in the cycle, behind the loop and
configuration ports. Rounding it behind that would put a second adder in series, so ``dfy_ec_tail`` forms
ρ of g's next value from a second sum that adds the rounding constant beside g's own, and ``dfy_ec_correction``
stores it as it comes. A force of the last tap is rounded from the force port.

The coefficient bank builds the operand of each tap's adder, and then the slip shift, the clamp, restart
and force of each tap's next value, as one AND-OR per bit over shared buses. A sum is clamped where it is
loaded, as one more term of that AND-OR, and reset enters through the selects, so neither costs a gate per
bit. What is left is mostly the 25-bit update adder, the 24 flops of each tap and the snapshot shadow with
its enable multiplexers. The leakage is round robin so that one shared shifter serves all taps. A leak on
every tap at once would need 80 barrel shifters and a third adder input per tap.
