Decision feedback equalizer (gdf_dfe)
=====================================

The equalizer takes the echo canceller residual one symbol at a time and returns one decision a symbol.
It normalizes the residual to the equalizer input x, runs a 24-tap FFE whose oldest tap is the cursor fixed at 1.0, scales the FFE output u by the gain g, subtracts a 96-tap FBF on past decisions and slices the result z.
The 23 precursor taps, the 96 FBF taps and g adapt by sign-error LMS.

We call the work done for one residual a pass.
The pass started by residual k decides symbol n = k - 23, because the cursor is the oldest tap.
Every number below is given for the pass that decides n.

.. code-block:: text

   residual k --> normalize --> x window x[n] .. x[n+23]
                                  | 2 multipliers, 12 slots
                                  v
                u = x[n] + sum c[-i] x[n+i] --> g u --(+)--> z --> slicer --> a[n], e[n]
                                                      ^ -F
                decisions a[n-1] .. a[n-96] --> FBF, 8 lanes, 12 slots, then b[1] a[n-1]

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - i_cfg, i_mode
     - in
     - cfg_t, mode_t
     - configuration and mode vector
   * - i_res_valid, i_residual, i_res_idx
     - in
     - 1, line_t, idx_t
     - residual k with its receive index
   * - i_norm_shift
     - in
     - 4
     - normalization shift s, 0 to 15
   * - i_freeze, i_g_release, i_snap_hold
     - in
     - 1, 1, 1
     - burst freeze, gain release and snapshot hold
   * - i_g_steer, i_g_steer_up
     - in
     - 1, 1
     - gain steering request from the AGC and its direction
   * - i_slice_switch, i_slice_switch_idx
     - in
     - 1, idx_t
     - pulse that moves the slicer to the data constellation from that index
   * - o_dec_valid
     - out
     - 1
     - one-cycle pulse, every other output below belongs to it
   * - o_dec_level, o_dec_idx
     - out
     - level_t, idx_t
     - a[n] and n (the receive index of the cursor residual)
   * - o_dec_data_const
     - out
     - 1
     - a[n] was sliced on the data constellation
   * - o_dec_const
     - out
     - const_e
     - the constellation a[n] was sliced on
   * - o_z, o_err, o_err_large
     - out
     - z_t, z_t, 1
     - z[n], e[n] and the large-error flag
   * - o_x_cursor
     - out
     - x_t
     - x[n]
   * - o_cm1, o_g, o_g_exp
     - out
     - coef_t, gain_t, 4
     - c[-1] and g as used for z[n], and the leading-one position of that g (0 when g is 0)
   * - i_snap_rd, i_snap_addr, o_snap_data
     - in, in, out
     - 1, 9, 32
     - coefficient read port
   * - o_sat_x, o_sat_u, o_sat_z, o_sat_err, o_sat_ffe, o_sat_fbf, o_sat_g
     - out
     - 1 each
     - saturation events

The decision outputs hold their values until the next o_dec_valid.
The saturation outputs are one-cycle pulses.

Formats
-------

.. list-table::
   :header-rows: 1

   * - quantity
     - bits
     - format
     - note
   * - residual r
     - 20
     - line format, integer
     - input
   * - x, u
     - 16
     - integer
     - at g = 1.0, 512 LSB of u is one level unit
   * - c visible
     - 16
     - Q2.14
     - used by the filter, o_cm1, snapshot
   * - c stored
     - 24
     - Q2.22
     - c visible is c stored >> 8
   * - g visible
     - 16
     - unsigned Q4.12
     - used by the filter, o_g, snapshot
   * - g stored
     - 24
     - unsigned Q4.20
     - g visible is g stored >> 8
   * - b visible
     - 20
     - 4 fractional bits, a sixteenth of a z LSB per level unit
     - used by the filter, snapshot
   * - b stored
     - 28
     - 8 fractional bits below b visible
     - b visible is b stored >> 8
   * - FFE accumulator
     - 36
     - 14 fractional bits below x LSB
     - internal
   * - F (FBF sum)
     - 32, then 28
     - a sixteenth of a z LSB, then integer z LSB after rounding
     - internal
   * - z, e
     - 16
     - Q7.9 level units
     - 512 LSB is one level unit
   * - a
     - 6
     - integer on the level grid
     - decision

In this section ``>>`` is an arithmetic shift right, which is floor division by a power of two (truncation toward minus infinity).
sat16(v) clamps v to -32768 .. 32767.
Every visible coefficient is the upper 16 bits (20 for b) of its stored word, so the filter truncates toward minus infinity.

b keeps four bits below the z LSB, because the FBF's resolution sets a floor under the slicer error that matters more the higher the SNR.
Each tap's truncation adds about LSB^2/12 times the mean square level to the error power, so at a quarter z LSB the 96 taps add about 170 z LSB^2 on PAM-16, which is 6 % of the error at the 45 dB of reference loop5.
On loop5 with PAM-16 the double-precision LMS of the equalizer's channel run lost 0.39 dB with b truncated to a quarter z LSB and 0.02 dB at a sixteenth, and on reference loop 1 with PAM-4 a quarter LSB cost 0.02 dB.
The stored b keeps its width and its LSB of 2^-12 z LSB a level unit, so the FBF step R(a * 2^12, mu) is exact up to mu = 15 on PAM-4, 13 on PAM-16 and 12 on PAM-32.
At the settled shift of 13 the PAM-32 step of an odd level a is (abs(a) + 1) / 2 in place of a / 2, and the equalizer's channel run on loop5 gave 44.70 dB with PAM-32 and with PAM-16 alike.

Datapath
--------

We give the arithmetic for one pass in the order the model must apply it.

Normalization:

- x[k] = sat16((r * 2^s + 8) >> 4), which rounds half up for s < 4 and is exact for s >= 4.
- o_sat_x pulses when the clamp acts.
- x[k] enters the window, which holds x[n] .. x[n+23] for this pass and x[n-1] .. x[n+22] for the previous one.

Coefficient update, described in its own section below, comes next, so the filter of pass n uses coefficients that already carry the update from e[n-1].

FFE and gain:

- acc = x[n] * 2^14 + 2^13 + sum over i = 1..23 of c[-i] * x[n+i], with c[-i] the visible Q2.14 value. The sum is exact.
- u[n] = sat16(acc >> 14), so u rounds half up. o_sat_u pulses when the clamp acts.
- gu = (g * u[n] + 2048) >> 12, with g the visible unsigned Q4.12 value. This rounds half up into z LSB and needs no clamp (21 bits).

FBF:

- F = (8 + sum over j = 1..96 of b[j] * a[n-j]) >> 4, with b[j] visible. The sum is exact in 32 bits, and the shift rounds it half up into z LSB.
- The 95 older terms (j = 2..96) are summed first, starting from the 8. b[1] * a[n-1] is added last, so the newest decision enters three clocks before a[n] is ready.

Equalizer output:

- z[n] = sat16(gu - F). o_sat_z pulses when the clamp acts.

Every decision history entry and every x entry is zero after reset, so the first decisions see zeros as their older decisions and samples.

Slicer
------

The slicer uses 2-PAM unless the data flag is set, and then the constellation that cfg.common.data_const held in the cycle of the last i_slice_switch pulse (PAM-32 for a code above 4).
A constellation apply after the switch therefore changes nothing until the retrain, so the far end's data keeps being sliced at its own width.
Let M be the constellation size and q = z >> h, with h = 14, 13, 12, 11, 10 for M = 2, 4, 8, 16, 32.
q is clamped to -M/2 .. M/2 - 1 and the decision is a[n] = (2q + 1) * 2^(h - 10).
This gives the nearest level, with a tie between two levels going to the upper one, and the outermost level for z beyond the grid.

- e[n] = sat16(a[n] * 512 - z[n]). o_sat_err pulses when the clamp acts.
  Because a[n] is the nearest level and every constellation reaches at least level 16, abs(e) is at most 24,576, so with the present grid the clamp never acts and o_sat_err never pulses.
- o_err_large is abs(e[n]) > (cfg.dfe.err_large >> (14 - h)), with the magnitude taken of the clamped e (so abs(-32768) = 32768) and err_large unsigned.
  The threshold is given at the 2-PAM spacing and halves with each finer constellation, so it keeps its ratio to the half spacing.
  The reset value (8 levels) is half the half spacing in every constellation: 8 levels in 2-PAM, 4 in PAM-4 and 1 in PAM-16.

The data flag follows these rules.

- A pulse on i_slice_switch arms the switch with i_slice_switch_idx.
- A decision whose pass sampled mode.phase other than PHASE_3B or PHASE_4 clears the armed switch and the data flag, and uses 2-PAM.
- Otherwise, when the switch is armed and (n - switch index) mod 256 < 128, the data flag is set and the switch disarmed before slicing, so that decision and every later one use the data constellation.
- A pulse wins over a clear in the same cycle. It reaches every decision whose o_dec_valid is two or more cycles after it.

o_dec_data_const is the flag the decision was sliced with, and o_dec_const the constellation (2-PAM while the flag is low).

Coefficient update
------------------

Every pass updates every coefficient once, before its filter reads it, with the error of the previous decision and the regressor of that same decision.
The update of pass n uses:

- e = e[n-1] and its large-error flag, both from the previous pass,
- x[n-1+i] for c[-i], u[n-1] for g, and a[n-1-j] for b[j].

All conditions below are sampled in the i_res_valid cycle that starts pass n (mode, i_freeze, i_g_release, i_g_steer, i_g_steer_up, i_snap_hold, the shift, leak and settle fields of i_cfg).

The update of a filter is enabled when all of these hold:

- the previous pass made a decision,
- mode.phase is not PHASE_QUIET,
- i_freeze and i_snap_hold are low,
- mode.burst_arm is low or the large-error flag of e[n-1] is low,
- the filter's own adapt bit is set (mode.ffe_adapt, mode.fbf_adapt, mode.g_adapt),
- for the FFE and the FBF, i_g_steer is low, so that they do not follow decisions taken at a wrong gain while the AGC steers g.

While i_g_release is high, the update of g is enabled only when the previous pass made a decision, mode.phase is not PHASE_QUIET, i_snap_hold is low, mode.g_adapt is set and z[n-1] lay inside the outer decision boundaries (the slicer's clamp of q did not act).
These conditions take the place of the ones above for g, so i_freeze and the large-error flag do not stop the update.
A released update uses no gear shift: its step is d = sign(u[n-1]) * (G >> 9) in stored LSB, where G is the stored 24-bit g (sign(0) taken as +1), so g moves by 2^-9 of itself a decision toward sign(e) sign(u).
Leakage applies as to any other update of g.

The monitor raises the release in a burst that outlasts an impulse, which is how a step of the far-end level shows.
Such a step scales x by some factor and the ideal g by its inverse, while the FFE (normalized to its cursor), the FBF (on decisions at the slicer's scale) and the echo canceller need no change.
So g alone follows the step, and the burst freeze keeps every other coefficient and the loop integrator.
A step proportional to g takes the same number of decisions for a rise and a drop of the level and on every loop, about 180 for 3 dB when every decision agrees.
The sign-error step u >> mu of the gears was tried first: at gear 0, and at twice that step, the master on reference loop 1 followed a 3 dB rise but not a 3 dB drop, which halves u, before the sequencer's ``margin_time``.
Decisions beyond the grid are skipped, because the slicer error of a clipped impulse sample there drives g down at every decision.

The update of g is also enabled while i_g_steer is high, when the previous pass made a decision, mode.phase is not PHASE_QUIET, i_snap_hold is low and mode.g_adapt is set.
A steered update ignores the error, the decision, i_freeze, the large-error flag and the outer boundary: its step is d = g >> 9 in stored LSB with the sign given by i_g_steer_up (+ when high), so g moves by 2^-9 of itself a decision in the direction that the AGC asks for.
It takes precedence over the release and the sign-error update of g, and leakage applies as to any other update of g.
The AGC raises the request in data mode from the far-end level alone (AGC specification, gain steering), so a level step is followed whatever the decisions are.

In a pass with mode.dfe_gear = 2 in which i_g_release and i_g_steer are low, the update of g is an acquisition update.
It is enabled as a released update is, and it takes the released step d = sign(u[n-1]) * (G >> 9).
After the clamp, g is raised to cfg.dfe.g_init * 2^7 stored LSB (half of g_init) if it lies below that.
Gear 2 occurs only in the receive-alone stages of the sequencer, where g has to move from g_init to a value set by the loop and by the normalization shift, between 2.0 and about 4.2 on the reference loops.
The sign-error step R(u, mu) is proportional to the input scale, so on reference loops 2 and 3 it took g hundreds of thousands of symbols to get there, and the FFE and FBF converged behind it.
The relative step covers that range in a few hundred agreeing decisions at any input scale.
Without the floor, an equalizer that starts with most decisions wrong let the FBF take over the decisions and drove g toward 0 (the master of reference loop 3 in the model link, from g = 2.0 to 0.004).
Gear 1 keeps R(u, mu), because the relative step there settled the equalizer one symbol late on loop 2 at its tracking phase.

In a pass with mode.dfe_gear = 3 in which i_g_release and i_g_steer are low, the update of g is enabled as at gears 0 and 1, and its step is d = R(sign(u[n-1]) * (G >> 9), cfg.dfe.g_mu_shift_3).
This is the released step made 2^g_mu_shift_3 times smaller, so at the reset shift of 5 g moves by 2^-14 of itself a decision toward sign(e) sign(u).
No floor applies.
A steer, a release or a burst can leave g a few tenths of a dB off when it ends, and on reference loop 1 an error of 0.1 dB in g already costs about 1 dB of slicer SNR.
The sign-error step R(u, 10) is about 2^-19 of g a decision at the reference input scale, so such an error took tens of thousands of decisions to return.
A sign-sign step of 2^-14 returns it within a few thousand and leaves g within about 0.01 dB RMS of its optimum.
Note that a steer takes precedence, so while the AGC keeps steering g toward a wrong level this step cannot return it.

sign(e) is +1 for e > 0, -1 for e < 0 and 0 for e = 0.
mu is the filter's shift for the gear in mode.dfe_gear (for example cfg.dfe.ffe_mu_shift_2 at gear 2), plus the settle shift y for the FBF and for c[-2] .. c[-23] on a settling pass (see Settling below).
The step d is formed from the regressor v and rounded half away from zero:

- R(v, mu) = v for mu = 0,
- R(v, mu) = sign(v) * ((abs(v) + 2^(mu - 1)) >> mu) for mu > 0.

R(-v, mu) is exactly -R(v, mu).
An arithmetic shift in its place would step one LSB further for a negative regressor than for the positive one, which adds a drift of half an LSB in the direction of sign(e) to every coefficient.
With the FBF at mu = 13 on loop 1 that drift took the slicer SNR from 33.5 to 26 dB within 300,000 symbols, and at gear 3 it already biases the FBF step of the PAM-16 and PAM-32 levels.
The error sign is then applied:

.. list-table::
   :header-rows: 1

   * - coefficient
     - step d (stored LSB)
     - new stored value before the clamp
     - clamp
   * - c[-i]
     - R(x[n-1+i], mu)
     - c + sign(e) * d - L(c)
     - -2^23 .. 2^23 - 1
   * - g
     - R(u[n-1], mu), relative at gears 2 and 3
     - g + sign(e) * d - L(g)
     - 0 .. 2^24 - 1
   * - b[j]
     - R(a[n-1-j] * 2^12, mu)
     - b - sign(e) * d - L(b)
     - -2^27 .. 2^27 - 1

The signs reduce e squared.
z grows with c[-i] by g x[n+i], with g by u, and falls with b[j] by a[n-j], while e = a - z, so c and g move with sign(e) times their regressor and b against it.

Leakage L(v) is sign(v) * (abs(v) >> cfg.dfe.leak_shift) in a leak pass and 0 otherwise, taken from the stored value before this pass's step.
It truncates toward zero, so a coefficient decays alike at either sign, and a coefficient below 2^leak_shift stored LSB in magnitude does not leak.
An arithmetic shift would take one LSB from every negative coefficient at each leak pass and leave the positive ones below 2^leak_shift, which is a drift of its own.
The leak shift does not follow the settle shift.
A leak counter decides leak passes.

- A pass that sampled PHASE_QUIET sets the counter to 0 and is no leak pass.
- Otherwise, with interval = cfg.dfe.leak_interval, the pass is a leak pass when interval is not 0 and counter + 1 >= interval, and the counter then goes to 0. In any other pass it goes to counter + 1, or stays 0 when interval is 0.

Leakage, like the step, acts only on a filter whose update is enabled.
An enabled update with e[n-1] = 0 still leaks.

Settling.
In data mode the gear 3 steps are the largest part of the slicer error that adaptation adds, most of it from the 96 FBF taps and the rest from the FFE.
A pass is a settling pass when its update is allowed (the five conditions above, less the filter's own adapt bit), mode.phase is PHASE_4 and mode.dfe_gear is 3.
It uses mu = cfg.dfe.fbf_mu_shift_3 + y for the FBF and mu = cfg.dfe.ffe_mu_shift_3 + y for c[-2] .. c[-23], where y is the settle shift.
While y is below cfg.dfe.settle_max the pass then counts up by one, and when the count reaches 256 cfg.dfe.settle_time 2^y, y goes up by one and the count returns to 0.
Each level therefore lasts twice as long as the one before, in step with the doubling time constant.
With settle_time = 0 the limit is 0, so y rises on every settling pass until it reaches settle_max.
Any other allowed pass sets y and its count to 0, and so does a clearing pass, so the shift starts again from gear 3 whenever the sequencer leaves data mode or lowers the gear.
A pass whose update is not allowed (a freeze, a snapshot hold or a large error under burst_arm) leaves both unchanged, and so does a pass in which only the gain release updates g.
A shift above 31 is taken as 31.
c[-1] and g keep their gear 3 shifts in every pass.
The timing loop reads c[-1], and a c[-1] that follows each phase step more slowly delays the master's loop, whose jitter on loop 1 rose from about 0.9 to 1.85/128 UI when c[-1] settled with the other taps.
With c[-1] at its gear 3 step the master's jitter and steps on loop 1 stayed as they were.
g must follow a step of the far-end level.

Each of o_sat_ffe, o_sat_fbf and o_sat_g pulses once in a pass in which the clamp acted on at least one coefficient of that filter.
These three and o_sat_u, o_sat_z and o_sat_err pulse in the o_dec_valid cycle, so a pass without a decision pulses none of them.
o_sat_x pulses at T + 1 for every residual.

Clear at retrain
----------------

A pass that sampled mode.phase = PHASE_QUIET makes no update.
It writes c = 0, b = 0 and g = cfg.dfe.g_init * 2^8 instead, before its filter reads them, so its z already uses the cleared coefficients.
It also sets the settle shift and its count to 0.
The decision histories and the x window are not cleared.

Timing
------

Cycle T is the i_res_valid cycle of residual k.
A value listed at T + m is registered at the end of cycle T + m - 1.

.. list-table::
   :header-rows: 1

   * - cycle
     - what
   * - T
     - residual, mode, i_freeze, i_snap_hold and the fields of the update sampled, x computed
   * - T + 1
     - x[k] in the window, pass control registered, o_sat_x
   * - T + 1 .. T + 12
     - issue slots 0 to 11, coefficient read in each lane
   * - T + 2 .. T + 13
     - coefficient update and write back, g and b[1] written at T + 2
   * - T + 3 .. T + 16
     - products and accumulation
   * - T + 17
     - FFE sum and FBF sum of the older taps complete, gain multiply starts
   * - T + 18
     - b[1] a[n-1] added to F
   * - T + 19
     - g u ready, 18 clocks after x
   * - T + 20
     - z ready, slicer
   * - T + 21
     - o_dec_valid with every decision output and the saturation pulses of the pass

The latency from i_res_valid to o_dec_valid is exactly 21 clocks (``DFE_DEC_LATENCY``).
cfg.dfe.g_init is read at T + 2 of a clearing pass, and cfg.dfe.err_large at T + 20, so a change of these fields takes effect at a pass boundary only when it is written while no pass runs.
The decision of receive index n leaves the unit 21 clocks after residual n + 23 arrives.

Slot use
--------

Two multipliers serve the FFE. Each is a 16 by 16 bit signed multiplier over two pipeline stages, with one more bit on the coefficient side so that the unsigned g fits.
Slot s (0 to 11) of multiplier A takes c[-(23 - 2s)], and slot s of multiplier B takes c[-(22 - 2s)].
Multiplier B idles in slot 11, and multiplier A takes g u at T + 17.
Eight shift-add lanes serve b[2] .. b[96], with lane l in slot s taking b[2 + 8s + l] and lane 7 idle in slot 11.
b[1] has its own update and product.
Every read mux is followed by a register.

Spacing
-------

A pass holds its shared resources from T + 1 to T + 20.
The next residual may arrive at T + 21 or later, so the unit takes a residual every 21 clocks indefinitely.
The block's shortest spacing is 23 clocks (at 4 MBd), which leaves two clocks in hand.
The error of pass n - 1 is visible from T + 21 of that pass, so even at a spacing of 21 it is there in the cycle T in which pass n samples it.
At a spacing of 20 the pass would sample the error of the decision before that one.

Start after reset
-----------------

The x window needs 23 older residuals before the cursor holds a real sample.
The first 23 passes after reset make no decision, do not touch the decision history and have no o_dec_valid.
The 24th residual after reset starts the first decision, whose cursor is the first residual.
A pass makes an update only when the previous pass made a decision, so pass 25 is the first that can adapt.

Reset
-----

The unit has one clock and one synchronous reset, which is the datapath reset of the block (hard or soft).
While reset is asserted the unit ignores i_res_valid and i_snap_rd, and an unfinished pass is dropped.
Reset leaves every coefficient at its cleared value (c = 0, b = 0, g = cfg.dfe.g_init * 2^8), every history entry and index at zero, the leak counter, the settle shift and its count at zero, the slicer on 2-PAM with the switch disarmed, and every output at zero.
A residual in the first cycle after reset starts a pass.

Settings
--------

The reset values were set by replaying residuals recorded from the loop1 link test through the bit-exact model of this unit, and against a least-squares equalizer fitted to the same samples.

* ``ffe_mu_shift`` = 1, 1, 2, 6, ``fbf_mu_shift`` = 4, 5, 6, 10 and ``g_mu_shift`` = 4, 5, 6 open the eye from a cold start within about 20,000 symbols, and the last gear leaves the slicer error about 1 dB above the least-squares equalizer's.
  ``g_mu_shift_2`` is not used, because gear 2 acquires g by the relative step.
  ``g_mu_shift_3`` = 5 scales the relative step of gear 3 to 2^-14 of g.
  Its useful range is 0 to 8, because G >> 9 is only about 2,700 at g = 1.3, so a shift of 13 rounds the step to zero.
  A faster FBF or g at gear 0 lets the FBF take over the decisions and drives g to zero.
  A slower c[-1] makes the master's loop see c[-1] follow each of its steps later, and its slicer SNR fell by up to 1.1 dB in the two-end model of loop 1, so c[-1] keeps the gear 3 step in data mode while the other FFE taps settle.
* ``leak_shift`` = 18 at ``leak_interval`` = 64 pulls back every c above 1/16, every b above 1/8 of a level per level and g, and costs 0.01 dB of slicer SNR in the equalizer's channel run on loop 1, where shift 16 costs 0.32 dB against the settled FBF step.
* ``settle_max`` = 3 and ``settle_time`` = 16 take the FBF's gear 3 shift from 10 to 13 and that of c[-2] .. c[-23] from 6 to 9 in data mode, in levels of 4,096, 8,192 and 16,384 passes. The FBF's part recovers the 0.39 dB that its gear 3 steps cost on loop 1, and a fourth level gains 0.02 dB more. The FFE's part gains 0.12 dB on loop 1 and 0.33 dB on loop5 in the equalizer alone.
* ``g_init`` = 2.0 starts g near its final value on the short reference loops (the AGC specification gives the range).
  With 1.5 the master's equalizer stalled from some starting phases of phase 2 on loop1, because g has to climb while the eye is still closed.
* ``err_large`` = 8 levels is half the 2-PAM half spacing, so the burst detector marks impulse errors in the 2-PAM phases and not the ordinary errors of phase 3B, where the echo canceller is still converging on this error.

Snapshot read port
------------------

The monitor presents a unit-local address, which is the snapshot word address minus SNAP_FFE_BASE.

.. list-table::
   :header-rows: 1

   * - i_snap_addr
     - word
     - o_snap_data
   * - 0 .. 22
     - c[-23] .. c[-1]
     - visible Q2.14, sign-extended
   * - 23 .. 118
     - b[1] .. b[96]
     - visible in sixteenths of a z LSB, sign-extended
   * - 119
     - g
     - visible unsigned Q4.12, zero-extended
   * - 120 .. 511
     - none
     - zero

A read in cycle t returns in cycle t + 3 (SNAP_READ_LATENCY) the value the coefficient held in cycle t + 1.
A read may be issued every cycle, and o_snap_data holds its value until the next read returns.
The port has its own muxes, so it never delays or changes a pass.
Passes write coefficients from T + 2 to T + 13, so values read while the updates are held (i_snap_hold sampled high at every T) belong to one symbol.

Assertions
----------

- The error index of every update equals the index of its FFE regressor, of its g regressor and of the newest decision in the FBF history.
- The FBF of decision n sees only decisions up to n - 1: the newest entry in the history is n - 1 when F is formed, and no decision enters the history during a pass.
- No residual arrives while a pass holds its resources (T + 1 .. T + 20).
- Residuals are at least 21 clocks apart (``DFE_PASS_CLOCKS``), the unit's own limit, two clocks inside the block's 23.
- An issue slot is never outside 0 .. 11.
- The settle shift is 0 after every allowed pass outside data mode or below gear 3, and after every clearing pass.
