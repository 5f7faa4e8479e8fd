gdf_ted
=======

gdf_ted turns each decision of the equalizer into one timing error for gdf_tloop.
It holds two detectors and picks one by ``mode.ted_sel``.

* Mueller and Mueller (M&M) runs in acquisition.
  It works on the FFE's cursor-position input x, or on the equalizer output z when we measure the M&M-only drift.
  On x its mean is h[-1] - h[1] of the unequalized channel, so the adapting FFE and FBF cannot pull it.
* The equalizer detector c[-1] + beta runs in tracking.
  c[-1] is the cursor-normalized precursor tap of the FFE, and beta is an offset looked up from the AGC's attenuation index.

The two detectors have slopes of opposite sign and different size.
Each has its own negate bit and right shift, which are set from the double-precision model's S-curves.

Inputs
------

Every input is sampled in the cycle of ``i_dec_valid``.
gdf_dfe must present the values of one symbol k in that cycle.

.. list-table::
   :header-rows: 1

   * - port
     - format
     - meaning
   * - ``i_dec_level``
     - level_t, 6-bit integer
     - decision a[k] on the level grid
   * - ``i_x_cursor``
     - x_t, 16-bit signed
     - FFE input at the cursor position for symbol k, the sample whose equalized value gave a[k]
   * - ``i_z``
     - z_t, Q7.9
     - equalizer output z[k]
   * - ``i_cm1``
     - coef_t, Q2.14
     - c[-1] as gdf_dfe shows it in that cycle
   * - ``i_beta_index``
     - 4-bit unsigned
     - beta table index from gdf_agc
   * - ``i_mode.ted_sel``
     - ted_sel_e
     - detector for this symbol

The mode is taken from the ``i_dec_valid`` cycle, so a mode change reaches the detector at the first decision after it.
We treat x and z as plain 16-bit integers below.
Their scales differ, which the shift absorbs.

Mueller and Mueller
-------------------

Let y be x for ``TED_MM_X`` and z for ``TED_MM_Z``.
The unused code 3 of ``ted_sel`` acts exactly as ``TED_MM_X`` (M&M on x with ``mm_negate`` and ``mm_shift``), and it counts as a mode other than ``TED_EQ`` for the handover.
The unit keeps the previous symbol's x, z and a in registers, updated at every decision in every mode.
Both previous samples are kept, so a change between ``TED_MM_X`` and ``TED_MM_Z`` pairs samples of the same kind.
At reset the previous x, z and a are zero.

For symbol k:

.. code-block:: text

   p      = y[k-1] * a[k] - y[k] * a[k-1]          exact, 23-bit signed
   r      = mm_negate ? -p : p                     exact, 24-bit signed
   te[k]  = sat16(r >>> mm_shift)

The mean of p is (h[-1] - h[1]) E[a^2], which rises as the sampling instant moves late.

Equalizer detector
------------------

.. code-block:: text

   q      = c[-1] + b                              exact, 17-bit signed
   r      = eq_negate ? -q : q                     exact, 18-bit signed
   te[k]  = sat16(r >>> eq_shift)

Here b is the effective beta that the symbol uses, defined below.
Both detectors share the output rule.
``>>>`` is an arithmetic right shift, that is, truncation toward minus infinity.
sat16 clamps to [-32768, 32767].

Effective beta and the handover
-------------------------------

The effective beta register (``o_beta_eff``, coef_t) is reset to zero.
While ``ted_sel`` is ``TED_MM_X`` or ``TED_MM_Z`` it holds its value and plays no part.
At a decision with ``ted_sel`` equal to ``TED_EQ`` the unit works in this order:

1. b is the register value, except at the first ``TED_EQ`` decision after a decision in another mode (or after reset).
   There b is sat16(-c[-1]) of this symbol, so q is zero and the detector output is exactly zero at the handover.
2. te[k] is formed from b as above.
3. The register takes b moved toward the target T = beta_table[``i_beta_index``] by at most ``beta_slew``:

   .. code-block:: text

      d = T - b                                     17-bit signed
      b_next = T            if |d| <= beta_slew
               b + slew     if d > beta_slew
               b - slew     if d < -beta_slew

So the ramp that follows the handover also serves every later index change, and an AGC index move never jumps the detector.

Beta settled
~~~~~~~~~~~~

``o_beta_settled`` tells the sequencer that the ramp has ended.
It is a register written at every decision, in the same cycle as the effective beta.
It is set by a ``TED_EQ`` decision whose b_next equals its target T, and cleared by any other decision (a ``TED_EQ`` decision still ramping, or a decision in another mode).
So it is high from 2 cycles after the decision that ends a ramp until 2 cycles after the next decision that finds beta away from the target, and low while the detector runs M&M.
With a ``beta_slew`` of zero it rises with the first ``TED_EQ`` decision.
The loop integrator in gdf_tloop is not touched at the handover.
With a ``beta_slew`` of zero, b_next is T at once and there is no ramp.

The index is taken at every decision, so a change of ``i_beta_index`` between two decisions only moves the target.

Output and latency
------------------

``o_te_valid`` pulses for one cycle exactly 4 cycles after each ``i_dec_valid``, with ``o_te``.
A decision is accepted every cycle, so any symbol spacing works.
``o_beta_eff`` is the register value, which changes 2 cycles after the decision, as does ``o_beta_settled``.

Saturation
----------

The unit has one saturation point, counted by ``o_sat_ted`` (SAT_TED).
It pulses with ``o_te_valid`` when sat16 clamped te[k], or when the handover's sat16(-c[-1]) clamped (c[-1] = -2.0).
Both clamps in one symbol give one pulse.

Configuration
-------------

.. list-table::
   :header-rows: 1

   * - field
     - format
     - use
   * - ``mm_negate``
     - 1 bit
     - negate the M&M error, both inputs
   * - ``mm_shift``
     - 4-bit unsigned, 0 to 15
     - M&M right shift
   * - ``eq_negate``
     - 1 bit
     - negate the equalizer detector's error
   * - ``eq_shift``
     - 4-bit unsigned, 0 to 15
     - equalizer detector right shift
   * - ``beta_slew``
     - 8-bit unsigned, C LSB per symbol
     - beta ramp rate, zero for no ramp
   * - ``beta_table``
     - 16 entries of coef_t
     - entry i sits in bits [16 i + 15 : 16 i]

Fields are read at each decision, so a write takes effect at the next one.

Starting values
---------------

The signs follow the double-precision model's S-curves, and the shifts its slopes at the equalizer input level that the AGC's normalization gives.
A positive error asks gdf_tloop for later sampling.

* Sampling late raises h[-1] and lowers h[1], so the M&M mean grows with the delay.
  ``mm_negate`` = 1 makes the loop pull back.
  With 2-PAM at the grid's +-16 and x at about 2^12.5 RMS, the model's M&M slope times the cursor share is about 2^17 per UI on loop1, and ``mm_shift`` = 5 brings it to about 2^12.
* Sampling late makes c[-1] more negative, because the precursor tap cancels a larger h[-1].
  The equalizer detector therefore falls with the delay, the opposite sign to M&M, and ``eq_negate`` = 0.
  Its slope is about 190 C LSB a step (2^14.6 per UI) on loop1 and loop2, and ``eq_shift`` = 3 brings it near the M&M gain.
* ``beta_slew`` = 1 moves beta by 0.1 in about 1,600 symbols, so the tracking loop follows the ramp without a jump.

Reset
-----

Reset clears the pipeline, ``o_te_valid``, the previous-symbol registers, the effective beta and ``o_beta_settled``, and marks the mode history as not ``TED_EQ``.
A decision in the first cycle after reset is taken normally.
