Channel, noise and receiver models
==================================

The top-level testbench joins two instances through a loop and hybrid model that we build as sampled pulse responses in Python with NumPy.
Three scripts in ``dv/model`` make everything the C++ harness reads, at test time, into a build folder:

* ``channel.py --out DIR`` writes the far-end and echo pulse responses of the five reference loops at the eight rates (``--rates 0,1`` picks fewer, and every loop is also written at its own rate),
* ``noise.py --out DIR`` writes the noise shaping filters and the impulse-noise schedules,
* ``receiver.py --out DIR`` runs the double-precision receiver on every loop at its own rate and writes its SNR bounds, detector S-curves, phase paths and the default beta table.

Each script checks its own output and exits non-zero when a check fails.
Nothing they write is committed.

Loop model
----------

Each loop is one uniform twisted pair, modelled as a two-port from its primary constants per unit length.
We use the parametric RLGC model of PE-insulated (PIC) cable, with the 26 AWG parameter set for the 0.4 mm pair and the 24 AWG set for the 0.5 mm pair, as published in Spectrum Management for Loop Transmission Systems (ANSI T1.417), annex on cable models.
Only the constants below are taken from it (per km, f in Hz).

.. code-block:: text

   R(f) = (roc^4 + ac f^2)^(1/4)
   L(f) = (l0 + linf (f/fm)^b) / (1 + (f/fm)^b)
   G(f) = g0 f^ge
   C(f) = cinf

.. list-table::
   :header-rows: 1

   * - constant
     - 0.4 mm (26 AWG)
     - 0.5 mm (24 AWG)
   * - roc (ohm/km)
     - 286.17578
     - 174.55888
   * - ac (ohm^4/km^4 Hz^2)
     - 0.14769620
     - 0.053073481
   * - l0 (H/km)
     - 675.36888e-6
     - 617.29539e-6
   * - linf (H/km)
     - 488.95186e-6
     - 478.97099e-6
   * - b
     - 0.92930728
     - 1.1529766
   * - fm (Hz)
     - 806.33863e3
     - 553.760e3
   * - cinf (F/km)
     - 49e-9
     - 50e-9
   * - g0 (S/km)
     - 43e-9
     - 234.87476e-15
   * - ge
     - 0.70
     - 1.38

The line is evaluated from gamma = sqrt((R + jwL)(G + jwC)) and Z0 = sqrt((R + jwL)/(G + jwC)).
We compute the terminated line with tanh and exp(-gamma l) instead of cosh and sinh, so long loops at high frequency do not overflow.
Insertion loss is the loss between a 100 ohm source and a 100 ohm load with the line in place, against the two connected directly.

Reference loops
~~~~~~~~~~~~~~~

Every reference loop has its own rate, and the tests run it there.
Loops 1 to 4 span the rates from 4 to 0.5 MBd and reach 4 km.
Loop5 is a short loop at 4 MBd for PAM-32, the 20 Mb/s case, which loop1 cannot carry.

.. list-table::
   :header-rows: 1

   * - loop
     - gauge (mm)
     - length (m)
     - rate (MBd)
     - rate step
     - loss at 1 MHz (dB)
     - loss at Nyquist (dB)
     - echo (dB)
     - far-end length (symbols)
     - echo length (symbols)
   * - loop1
     - 0.5
     - 750
     - 4.0
     - 0
     - 15.28
     - 22.03
     - -17.9
     - 230
     - 240
   * - loop2
     - 0.4
     - 1500
     - 2.0
     - 3
     - 38.11
     - 38.11
     - -19.3
     - 149
     - 240
   * - loop3
     - 0.5
     - 3000
     - 1.0
     - 5
     - 61.16
     - 42.60
     - -18.6
     - 98
     - 240
   * - loop4
     - 0.5
     - 4000
     - 0.5
     - 7
     - 81.55
     - 40.85
     - -18.0
     - 61
     - 240
   * - loop5
     - 0.5
     - 150
     - 4.0
     - 0
     - 3.04
     - 4.40
     - -17.7
     - 314
     - 387

The loss at Nyquist, the echo and the lengths are at the loop's own rate.
A loop carries PAM-M when the receiver model's SNR at its MMSE-optimal phase, under the reference noise (background plus NEXT from one disturber), is at least 3 dB above the SNR at which PAM-M reaches a symbol error rate of 1e-7.
The 3 dB are the 0.5 dB window of the link's SNR target plus the 2.5 dB by which the margin monitor's PAM-4 threshold sits above that point.

.. list-table::
   :header-rows: 1

   * - constellation
     - SNR at a symbol error rate of 1e-7 (dB)
     - SNR a loop must leave (dB)
   * - 2-PAM
     - 14.32
     - 17.32
   * - PAM-4
     - 21.43
     - 24.43
   * - PAM-8
     - 27.71
     - 30.71
   * - PAM-16
     - 33.80
     - 36.80
   * - PAM-32
     - 39.85
     - 42.85

Loop1 is the loop of the existing link tests and keeps its length.
Loops 2 to 4 have round lengths that leave at least 4 dB more than PAM-4 needs, as room for what the block loses against the model.
At 250 m more, loop2 and loop3 would no longer carry PAM-4.
Loop5 at 150 m leaves PAM-32 4.8 dB over its 1e-7 point, and the next 50 m take 1.6 dB of that.

Front end and hybrid
--------------------

Both ends have the same front end.
The line driver is a voltage source behind 100 ohm, and the receiver input is 100 ohm, so each end terminates the line in 100 ohm.
A 1:1 transformer at each end is modelled as its magnetizing inductance across the line, 398 uH, which puts the high-pass corner at 20 kHz against the 50 ohm of source and line in parallel.

The hybrid is fixed.
It subtracts from the line-port voltage a replica made by the same source driving a balance network, which is the nominal line impedance of 135 ohm (resistive) in parallel with the same magnetizing inductance.
The echo is therefore the mismatch between the balance network and the actual loop input impedance, seen through the transformer, and it is zero on a loop that matches the balance.
We picked 135 ohm, the magnitude of the 0.4 mm line impedance near 150 kHz.
Over all five loops and all eight rates the echo stays between -15.6 dB and -19.5 dB.

The echo figure is the energy of the echo pulse response over that of the own transmit pulse at the line port of a loop that matches the balance network, both at the ADC.

The DAC holds each word for a quarter symbol (zero-order hold of width T/4).
The reconstruction filter after the DAC and the anti-alias filter before the ADC are second-order Butterworth low-passes with their corner at 0.6/T, so they scale with the rate.

.. list-table::
   :header-rows: 1

   * - constant
     - value
   * - DAC full scale
     - +-8192 LSB is +-1.0 V differential at the line into a matched 100 ohm load (source EMF 2.0 V)
   * - ADC full scale
     - +-2048 LSB is +-1.0 V at the PGA input times the PGA gain
   * - PGA gain
     - 0.75 dB a code, 0 dB at code 0, 47.25 dB at code 63
   * - source and load impedance
     - 100 ohm
   * - transformer magnetizing inductance
     - 398 uH (20 kHz corner)
   * - hybrid balance
     - 135 ohm in parallel with 398 uH
   * - reconstruction and anti-alias filters
     - second-order Butterworth, corner 0.6/T

Pulse responses
~~~~~~~~~~~~~~~

For every loop and rate step, ``channel.py`` computes the response to one DAC word of full scale (a 1.0 V step held for T/4) through

* (a) the far-end path: reconstruction filter, source, transformer, line, transformer, load, anti-alias filter,
* (b) the echo path: reconstruction filter, hybrid output, anti-alias filter.

It works in the frequency domain on 2^20 points at 512 points a symbol (128 a DAC word) and returns to the time domain by an inverse FFT.
The responses start at the beginning of the DAC hold.
The far-end response runs until its envelope has fallen 70 dB below its peak and less than -60 dB of its energy is left, rounded up to whole symbols.
The second rule sets the length of the short loops, whose transformer tail stays below the envelope limit for a long time.
The echo response covers at least 240 symbols, and longer if it has not fallen 70 dB by then.

The RLGC model is not exactly causal.
A small part of each response falls before t = 0 in the inverse FFT, and we drop it.
The checks bound it at -55 dB of the far-end energy and -40 dB of the echo energy.
The far-end part is largest on loop5 (-59.5 dB at 4 MBd), and below -70 dB on loops 1 to 4.
The harness uses the same truncated responses as the receiver model, so the two stay consistent.

Past 50 dB of loss, the part of the far-end response cut off at the 70 dB limit shows in its spectrum.
The spectrum check therefore allows 0.1 dB there instead of 0.01 dB, which only concerns loops 3 and 4 at rates well above their own.

Noise models
------------

``noise.py`` gives every noise source as a linear-phase FIR filter at the ADC sample rate (four samples a symbol).
The harness drives each filter with its own unit-variance white Gaussian sequence, one value an ADC sample, and adds the output in volts at the PGA input.
The filters are designed by frequency sampling of the target PSD after the anti-alias filter, folded at the ADC rate, and windowed to 257 taps (Kaiser, beta 8).

.. list-table::
   :header-rows: 1

   * - source
     - model
   * - background
     - white, -140 dBm/Hz into 100 ohm at the receiver input (1e-15 V^2/Hz one-sided)
   * - crosstalk
     - NEXT from 1 disturber of the same system: the own transmit PSD times 8.818e-14 (n/49)^0.6 f^1.5 (f in Hz), the 1 % worst-case NEXT coupling of Spectrum Management for Loop Transmission Systems (ANSI T1.417), annex on crosstalk models
   * - impulse
     - bursts of the background filter's shape at 50 mV RMS, 25 us long, Poisson arrivals at 40 a second, seed 1
   * - disturber transmit level
     - ``SHAPE_COEF`` at the reset values of ``cfg.tx.gain`` (111, that is 0.867) and the data constellation (PAM-4, level power 320), a DAC word RMS of 3611 LSB

.. list-table::
   :header-rows: 1

   * - rate (MBd)
     - background (uV RMS)
     - NEXT (uV RMS)
   * - 4.0
     - 51.6
     - 1144
   * - 2.0
     - 36.5
     - 680
   * - 1.0
     - 25.8
     - 404
   * - 0.5
     - 18.3
     - 240

The transformer's effect on the noise below 20 kHz is left out, because a 257-tap filter cannot resolve it and it carries a negligible part of the noise power.

The impulse schedule lists the first ADC sample of every burst over 1,000,000 symbols.
A burst is the burst filter (unit output variance) driven by white Gaussian samples, times 50 mV, for the burst length given in the file's first line.
A test that needs a burst at a given symbol can place one there instead of using the schedule.

File format
-----------

Every response and filter is a little-endian binary file: a 64-byte header and then ``count`` float64 values.

.. list-table::
   :header-rows: 1

   * - offset
     - type
     - field
   * - 0
     - char[8]
     - ``GDFRESP1``
   * - 8
     - uint32
     - kind: 1 far-end pulse, 2 echo pulse, 3 noise FIR
   * - 12
     - uint32
     - values a symbol: 512 for pulses, 4 for FIRs
   * - 16
     - uint64
     - count of float64 values after the header
   * - 24
     - float64
     - symbol rate (Bd)
   * - 32
     - float64
     - sample rate of the values (Hz)
   * - 40
     - float64
     - time of the first value after the start of the DAC hold (s), 0
   * - 48
     - uint32
     - loop, 0 to 4 (0 for noise)
   * - 52
     - uint32
     - rate step, 0 to 7
   * - 56
     - uint32
     - format version, 1
   * - 60
     - 4 bytes
     - zero

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``loopN_rateR_far.f64``
     - far-end pulse of loop N (1 to 5) at rate step R, volts at the PGA input per full-scale DAC word
   * - ``loopN_rateR_echo.f64``
     - echo pulse, same units
   * - ``noise_white_rateR.f64``, ``noise_next_rateR.f64``
     - background and NEXT FIRs, volts per unit input
   * - ``noise_burst_rateR.f64``
     - burst FIR with unit output variance
   * - ``impulse_rateR.txt``
     - burst RMS, length in ADC samples, rate and seed on the first line, then one start sample a line
   * - ``channel_manifest.txt``, ``noise_manifest.txt``
     - one line a file: name, kind, loop, rate step, symbol rate, sample rate, count

The voltage at the PGA input of one end is

.. code-block:: text

   v(t) = sum_n d_far[n] / 8192 * p_far(t - t_far[n])
        + sum_n d_own[n] / 8192 * p_echo(t - t_own[n])
        + noise

where d are the 14-bit DAC words, t_far[n] and t_own[n] the strobe instants at which the far-end and the own front end take word n, and p is read from the file by linear interpolation on its grid (T/512) and is zero past its end.
The ADC word of strobe J is clamp(round(2048 * 10^(0.75 c / 20) * v(t_J)), -2048, 2047), with c the PGA code in force.
Crystal offsets are made by the strobe instants alone, so the files do not change with them.

Receiver model
--------------

``receiver.py`` models the block's receiver in double precision, each loop at its own rate.
It reads ``SHAPE_COEF``, the filter sizes and the coefficient format from ``rtl/pkg/gdf_pkg.sv``.
The transmit shaping filter is ``SHAPE_COEF`` at the DAC rate and the matched filter is the same 16 taps at the ADC rate (the shape is symmetric), as in the transmitter and receive front end specifications.
The DC removal of the receive front end is left out, because its corner is far below the transformer's.

The symbol-rate channel at the matched filter output is

.. code-block:: text

   x[k] = sum_j h[j] a[k - j] + v[k],   h[j] = g(t_s + j T),   g = SHAPE_COEF * SHAPE_COEF * p_far (at T/4 spacing)

where t_s is the sampling instant of the newest matched filter sample after the start of the DAC hold of the symbol's tap h[0] (strobe 4j + 4 of the transmitter specification).
The noise v holds the background (and NEXT in the second scenario), the ADC quantization at the PGA code below, and the residual echo, each taken through the anti-alias and matched filters to its exact symbol-rate autocorrelation.
The model has two operating points.

* Full duplex. Both ends send the data constellation at ``cfg.tx.gain``, both at their reset values read from ``sw/gdf_regs.h`` (PAM-4 and 111 when this was written), so the echo and the far-end signal have the disturber level of the noise table.
  At gain 111 no constellation reaches the DAC clamp.
  The PGA code is the one nearest the AGC's reset power target (``cfg.agc.power_target``, 1024 when this was written, an ADC RMS of 362 LSB) for far-end signal, echo and noise together.
  The residual echo is the echo at the matched filter output 50 dB down (the required echo return loss enhancement) plus the echo energy past the 240 canceller taps, white at symbol rate.
* Receive alone. The far end sends 2-PAM, this end is silent, and there is no echo. The PGA code is set on the far-end signal and the noise. This is the slave in phase 1 and the master in phase 2, where each end travels from the M&M lock to its tracking point.

The equalizer is the block's MMSE decision feedback equalizer.
The FFE has 24 taps with the cursor on the oldest one, u = x[k-23] + sum c[-i] x[k-23+i], then the scalar gain g, and the FBF cancels 96 past decisions.
At every sampling phase we solve the unconstrained MMSE filter w for the target a[k-23] with correct past decisions, take b as the combined response at the 96 past positions, and read c = w / w[0] and g = w[0].
The slicer SNR bound is the symbol variance over the MMSE.
A Monte-Carlo run of 400,000 2-PAM symbols checks the formula at the tracking optimum and at the MMSE-optimal phase to within 0.3 dB.

A phase is feasible when the block can hold its solution:

* every c[-i] inside Q2.14 (magnitude below 2),
* g positive and below 16 (unsigned Q4.12),
* every b inside its 16 bits (magnitude below 64 level units).

g is scaled to the block with the normalization shift that leaves the equalizer input at its lowest RMS (2^12, against the target of 2^12.5), where g is largest.
Before the pulse peak the unconstrained solution often has a negative cursor weight w[0], so g would be negative.
Such phases come within about 1.5 dB of the infinite DFE bound, but the block cannot hold them.

The model writes its results as text, each file with its column names on a ``#`` line.

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``receiver_results.txt``
     - one line a loop and noise scenario. The first 23 columns are losses, beta index, AGC attenuation and its index, PGA code, echo over far-end power, M&M lock, tracking optimum (steps from the peak, t_s in UI, and the fraction of t_s in 1/128 UI as ``opt_frac_steps``), its slicer SNR bound (``snr_dB``), unbiased SNR, c[-1], both slopes, the cursor share, the MMSE-optimal phase with its SNR and c[-1], and the infinite DFE bound. Then come the rate step and rate, the echo, the SNR and c[-1] at the lock, the MMSE-optimal phase's t_s, fraction, unbiased SNR, slopes, g and bound, the path figures, the margins over the PAM-4 and PAM-32 points, the largest constellation the loop carries, and the receive-alone c[-1] at the MMSE-optimal phase with its full-duplex shift
   * - ``scurve_loopN_white.txt``, ``scurve_loopN_white_next.txt``
     - one line a phase step: MMSE, SNR, unbiased SNR, M&M S-curve, c[-1], g and the largest coefficient magnitude, g in the block's units, the largest b and whether the phase is feasible
   * - ``path_loopN_white.txt``, ``path_loopN_white_next.txt``
     - one line a step from the M&M lock to the MMSE-optimal phase, receive alone: SNR, unbiased SNR, c[-1] and whether the step is feasible
   * - ``beta_sweep.txt``
     - one line a cable length of the sweep: loss at 2 MHz, M&M lock, MMSE-optimal phase, c[-1], SNR, AGC attenuation
   * - ``beta_table.txt``, ``beta_table_agc.txt``
     - the 16 betas as real numbers, Q2.14 integers and 16-bit hex words, indexed by the loss at Nyquist and by the AGC's attenuation estimate

Phase sweep and the optimum
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The phase is counted in 1/128 UI steps from the peak of g, later being positive, as for ``o_phase_dir``.
We sweep from -1024 to +128 steps, because the equalizer's cursor need not sit within half a UI of the peak, and a check fails if the MMSE-optimal phase falls on an end of the sweep.

* The M&M lock is the zero of h[-1] - h[1] nearest the peak, where acquisition settles.
* The tracking optimum is the MMSE minimum reached by walking downhill from the M&M lock.
* The MMSE-optimal phase is the phase of least MMSE over the whole sweep among the feasible phases.
  This is the phase the phase target refers to, and beta is set for it.

The M&M S-curve is (h[-1] - h[1]) / h[0], the mean of the gdf_ted product over E[a^2] h[0].
The equalizer detector's S-curve is c[-1] of the MMSE solution at each phase.

Results
~~~~~~~

The link tests compare their slicer SNR with ``feasible_snr_dB``, the SNR at the MMSE-optimal phase in the row of the loop, rate and noise they run, and their sampling phase with that phase.
With background noise only:

.. list-table::
   :header-rows: 1

   * - loop
     - rate (MBd)
     - M&M lock (steps)
     - SNR at the lock (dB)
     - c[-1] at the lock
     - tracking optimum (steps)
     - SNR (dB)
     - c[-1]
     - MMSE-optimal phase (steps)
     - SNR (dB)
     - c[-1]
     - infinite DFE bound (dB)
   * - loop1
     - 4.00
     - 15.2
     - 39.61
     - -0.60936
     - 17
     - 39.62
     - -0.63235
     - 17
     - 39.62
     - -0.63235
     - 50.62
   * - loop2
     - 2.00
     - 13.5
     - 33.25
     - -0.84129
     - -47
     - 39.39
     - -0.28661
     - -47
     - 39.39
     - -0.28661
     - 40.83
   * - loop3
     - 1.00
     - 6.0
     - 33.02
     - -0.68109
     - -48
     - 35.73
     - -0.25752
     - -153
     - 36.19
     - 1.98275
     - 36.24
   * - loop4
     - 0.50
     - -4.8
     - 33.22
     - -0.32191
     - -20
     - 33.38
     - -0.22568
     - -122
     - 33.71
     - 1.97939
     - 33.83
   * - loop5
     - 4.00
     - -1.1
     - 47.32
     - -0.14215
     - 29
     - 47.92
     - -0.39321
     - 29
     - 47.92
     - -0.39321
     - 54.27

With NEXT from one disturber added:

.. list-table::
   :header-rows: 1

   * - loop
     - rate (MBd)
     - M&M lock (steps)
     - SNR at the lock (dB)
     - c[-1] at the lock
     - tracking optimum (steps)
     - SNR (dB)
     - c[-1]
     - MMSE-optimal phase (steps)
     - SNR (dB)
     - c[-1]
     - infinite DFE bound (dB)
   * - loop1
     - 4.00
     - 15.2
     - 32.18
     - -0.60859
     - -26
     - 33.93
     - -0.24143
     - -26
     - 33.93
     - -0.24143
     - 37.62
   * - loop2
     - 2.00
     - 13.5
     - 22.04
     - -0.82607
     - -62
     - 27.84
     - -0.18961
     - -169
     - 28.65
     - 1.80996
     - 29.70
   * - loop3
     - 1.00
     - 6.0
     - 24.88
     - -0.67541
     - -53
     - 27.55
     - -0.22392
     - -158
     - 28.47
     - 1.63623
     - 29.10
   * - loop4
     - 0.50
     - -4.8
     - 28.67
     - -0.32283
     - -23
     - 28.89
     - -0.20858
     - -131
     - 29.59
     - 1.89054
     - 29.90
   * - loop5
     - 4.00
     - -1.1
     - 44.61
     - -0.14215
     - 7
     - 44.65
     - -0.19889
     - 7
     - 44.65
     - -0.19889
     - 48.00

Against the constellations, with NEXT at the MMSE-optimal phase:

.. list-table::
   :header-rows: 1

   * - loop
     - SNR with NEXT (dB)
     - over the PAM-4 point (dB)
     - over the PAM-32 point (dB)
     - largest constellation with NEXT
     - largest constellation, background only
   * - loop1
     - 33.93
     - 12.50
     - -5.92
     - PAM-8
     - PAM-16
   * - loop2
     - 28.65
     - 7.21
     - -11.20
     - PAM-4
     - PAM-16
   * - loop3
     - 28.47
     - 7.04
     - -11.38
     - PAM-4
     - PAM-8
   * - loop4
     - 29.59
     - 8.16
     - -10.25
     - PAM-4
     - PAM-8
   * - loop5
     - 44.65
     - 23.22
     - 4.80
     - PAM-32
     - PAM-32

Every loop carries PAM-4 with NEXT, loop1 carries PAM-8, and loop5 carries PAM-32 with 4.8 dB over its 1e-7 point.
Loop1 leaves 33.9 dB with NEXT against the 42.85 dB that PAM-32 needs, which is why loop5 exists.
With background only, loop1 and loop2 come within 0.5 dB of the PAM-32 point but still miss its margin.

On loop1 and loop5, and on loop2 with background only, the MMSE-optimal phase is the tracking optimum.
On loops 2 to 4 otherwise it lies 0.8 to 0.84 UI before the tracking optimum and gains 0.3 to 0.9 dB over it.
There the limit that stops it is c[-1], which reaches 1.64 to 1.98 against the Q2.14 bound of 2, so an LMS equalizer at that phase runs close to saturation.
On loop1 and loop5 a check of c alone would pick a phase 2 to 4 UI before the peak, which gains up to 9.8 dB with background noise and 1.0 dB with NEXT, but whose solution has a negative g.

The M&M detector rises as sampling moves late and c[-1] falls, on every loop at both phases, so the two detectors have opposite signs.
With the timing loop stepping later on a positive error, M&M needs ``mm_negate`` = 1 and the equalizer detector ``eq_negate`` = 0 for a stable lock.
The slopes are per 1/128 UI step, and g is in the block's units as above.

.. list-table::
   :header-rows: 1

   * - loop
     - noise
     - M&M slope at the tracking optimum
     - c[-1] slope there
     - M&M slope at the MMSE-optimal phase
     - c[-1] slope there
     - g there
   * - loop1
     - background
     - +1.150e-02
     - -1.164e-02
     - +1.150e-02
     - -1.164e-02
     - 3.340
   * - loop1
     - with NEXT
     - +1.233e-02
     - -6.919e-03
     - +1.233e-02
     - -6.919e-03
     - 3.086
   * - loop2
     - background
     - +1.244e-02
     - -6.623e-03
     - +1.244e-02
     - -6.623e-03
     - 4.057
   * - loop2
     - with NEXT
     - +1.387e-02
     - -5.713e-03
     - +8.940e-02
     - -3.061e-02
     - 1.885
   * - loop3
     - background
     - +1.326e-02
     - -5.837e-03
     - +5.534e-02
     - -5.141e-02
     - 1.669
   * - loop3
     - with NEXT
     - +1.369e-02
     - -5.652e-03
     - +6.198e-02
     - -2.722e-02
     - 1.980
   * - loop4
     - background
     - +1.480e-02
     - -5.881e-03
     - +6.275e-02
     - -5.517e-02
     - 1.289
   * - loop4
     - with NEXT
     - +1.494e-02
     - -5.723e-03
     - +8.118e-02
     - -3.556e-02
     - 1.373
   * - loop5
     - background
     - +1.632e-02
     - -1.030e-02
     - +1.632e-02
     - -1.030e-02
     - 2.200
   * - loop5
     - with NEXT
     - +1.401e-02
     - -7.514e-03
     - +1.401e-02
     - -7.514e-03
     - 2.108

In Q2.14 the c[-1] slope at the MMSE-optimal phase is 109 to 191 LSB a step where that phase is the tracking optimum, and 446 to 904 LSB a step where it lies earlier.
The M&M slope in te LSB a step is about mm_slope * cursor_share * X * sqrt(E[a^2]) / 2^mm_shift, where X is the RMS of the equalizer input in x LSB and E[a^2] is 256 for 2-PAM.

Path from the M&M lock
~~~~~~~~~~~~~~~~~~~~~~

Each end travels from its M&M lock to the MMSE-optimal phase while it alone receives, with the equalizer-based detector following c[-1] of an equalizer that adapts on 2-PAM decisions.
We solve the receive-alone equalizer at every step of that travel.
The travel is sound when c[-1] is monotonic along it, so that c[-1] + beta has one zero, and when the 2-PAM SNR stays at or above 11.4 dB, a symbol error rate of 1e-4, which we take as good enough for decision-directed adaptation.

.. list-table::
   :header-rows: 1

   * - loop
     - noise
     - steps
     - c[-1] at the lock
     - c[-1] at the end
     - monotonic
     - least 2-PAM SNR (dB) at step
     - steps out of format
     - full-duplex shift (steps)
   * - loop1
     - background
     - 2
     - -0.609
     - -0.632
     - yes
     - 40.19 at 15
     - 0
     - 0.0
   * - loop1
     - with NEXT
     - 41
     - -0.608
     - -0.241
     - yes
     - 31.45 at 15
     - 0
     - 0.0
   * - loop2
     - background
     - 60
     - -0.842
     - -0.287
     - yes
     - 39.64 at 13
     - 0
     - 0.0
   * - loop2
     - with NEXT
     - 182
     - -0.823
     - 1.759
     - yes
     - 21.34 at 13
     - 0
     - 1.7
   * - loop3
     - background
     - 159
     - -0.682
     - 2.578
     - yes
     - 49.89 at 6
     - 9
     - -10.3
   * - loop3
     - with NEXT
     - 164
     - -0.675
     - 1.559
     - yes
     - 24.60 at 6
     - 0
     - 2.8
   * - loop4
     - background
     - 117
     - -0.321
     - 2.615
     - yes
     - 51.26 at -78
     - 9
     - -10.1
   * - loop4
     - with NEXT
     - 126
     - -0.322
     - 1.655
     - yes
     - 29.03 at -67
     - 0
     - 6.8
   * - loop5
     - background
     - 30
     - -0.142
     - -0.393
     - yes
     - 48.20 at -1
     - 0
     - 0.0
   * - loop5
     - with NEXT
     - 8
     - -0.142
     - -0.199
     - yes
     - 44.53 at -1
     - 0
     - 0.0

c[-1] is monotonic on every loop in both scenarios, with no step against its trend.
The least 2-PAM SNR on the way is 21.3 dB (loop2 with NEXT, at the lock), 10 dB above what the decisions need.
The travel therefore needs no tabled walk before the handover on these loops.

Two effects remain.

* On loops 3 and 4 with background only, the receive-alone equalizer needs c[-1] above 2 on the last 9 steps (2.58 and 2.61 at the end), because without echo it can cancel more precursor than in full duplex. Its c[-1] saturates there, and a beta for that phase cannot be reached receive alone.
* The receive-alone c[-1] at the MMSE-optimal phase is not the full-duplex one, because the noise differs. The last column gives where the full-duplex loop settles if beta is the receive-alone c[-1] (later is positive). With NEXT this is 1.7, 2.8 and 6.8 steps on loops 2 to 4, against the 2-step phase target, about -10 steps on loops 3 and 4 with background only, and zero on loops 1 and 5.

Beta table
~~~~~~~~~~

The reset values of the beta table come from the bit-exact model, because the block's sign-error LMS at its final gear settles c[-1] away from the MMSE solution.
``make beta-table`` makes them outside CI in about 15 minutes (7 for the sweep script and 8 for the generator), writes ``sw/beta_table.txt`` and regenerates the register files from it.
``sw/gen_regmap.py`` takes the reset value of every ``CFG_BETA`` entry from that file.

* ``dv/model/beta_sweep.py`` writes the far-end pulse at 4 MBd of every cable of the sweep with the functions of ``channel.py``, the background and NEXT filters of ``noise.py``, and each cable's tracking phase from ``receiver.py`` with NEXT (the MMSE minimum reached downhill from the M&M lock).
* ``dv/model/beta_table.cpp`` runs one cable at a time. The far end's transmitter model sends 2-PAM idle, as a master does in phase 1, through the harness's channel model (DAC history, pulse convolution and the noise sources). The ADC instants of this end are placed so that the selected sample of every symbol lies at the tracking phase.
* The bit-exact receive front end, AGC and equalizer run the slave's receive-alone stages at the reset configuration: 200 symbols of wait, ``agc_time`` of PGA acquisition, the latch, then stage ADAPT through the gear schedule, with ``atten_from_g`` from ``gear_time_2``.
* c[-1] is averaged over 30,000 symbols that start 10,000 symbols after ``gear_time_3``. The index is the one the AGC gives at the end of that window.

A cable is settled when its decisions over the window match the far-end symbols (best lag, not inverted) with an error rate of at most 1e-3, the mean c[-1] of the two halves of the window differ by at most 0.005, which is less than one phase step of the c[-1] slope, c[-1] lies within 0.05 of the model's at the tracking phase, and the SNR of the window is at most 5 dB below the model's bound.
The last two rules reject an equalizer that ends on another solution of the sign-error LMS with error-free decisions.
Such a cable reached 7 to 12 dB less SNR than the model at the same phase with c[-1] 0.08 to 0.14 short of the model's (0.4 mm 700 and 900 m, 0.5 mm 900 m), and in the mean of index 4 it moved the entry from about 0.24 to 0.203, which put the tracking point of loop1 about 5 steps early.
A settled cable falls 1 to 3.4 dB short of the model, which is the equalizer's own loss, largest on the short cables at 2 MBd.
A cable that does not settle at the fixed phase is run again from its M&M lock, and it steps to the tracking phase one step every 64 symbols from ``gear_time_2`` on, so that it arrives before gear 3.
Its row gives the second run.

We use beta = -c[-1], which makes c[-1] + beta zero at the tracking phase.
An index takes the mean beta of the settled cables that land in it.
An index that no settled cable reaches takes the entry of the nearest index that one does, the lower on a tie.

The sweep runs both gauges from 100 m in 100 m steps, to 2,000 m of 0.4 mm and 2,600 m of 0.5 mm, which is past 73 dB of loss at 2 MHz.
The estimate column is ``o_atten`` in dB at the end of the window.

==========  ==========  ==================  =============  ============  ================  ===============  ===================  =============  =====  ===============
gauge (mm)  length (m)  loss at 2 MHz (dB)  phase (steps)  c[-1], model  c[-1], bit-exact  SNR, model (dB)  SNR, bit-exact (dB)  estimate (dB)  index  result
==========  ==========  ==================  =============  ============  ================  ===============  ===================  =============  =====  ===============
0.4         100         3.67                10             -0.20881      -0.20882          44.65            42.54                5.0            1      settled
0.4         200         7.33                13             -0.28254      -0.28258          41.30            39.79                7.5            1      settled
0.4         300         10.99               8              -0.29461      -0.29462          39.14            37.85                10.0           2      settled
0.4         400         14.65               0              -0.28790      -0.28810          37.27            36.04                12.5           3      settled
0.4         500         18.32               -11            -0.26443      -0.26410          35.46            34.36                14.5           3      settled
0.4         600         21.98               -23            -0.24134      -0.24077          33.68            32.65                17.0           4      settled
0.4         700         25.65               -36            -0.22014      -0.21010          31.86            30.13                19.5           4      settled
0.4         800         29.31               -48            -0.21143      -0.20412          29.71            28.53                22.0           5      settled
0.4         900         32.97               -57            -0.23084      -0.22452          27.03            26.09                24.5           5      settled
0.4         1000        36.64               -63            -0.27460      -0.23517          23.95            22.77                26.5           6      settled
0.4         1100        40.30               -71            -0.30988                        20.85                                                       error rate 0.22
0.4         1200        43.97               -81            -0.33121                        17.98                                                       inverted cursor
0.4         1300        47.63               -95            -0.31208                        15.46                                                       error rate 0.5
0.4         1400        51.29               -110           -0.26341                        13.33                                                       inverted cursor
0.4         1500        54.96               -128           -0.16899                        11.60                                                       error rate 0.5
0.4         1600        58.62               -148           -0.03737                        10.21                                                       inverted cursor
0.4         1700        62.28               -169           0.11235                         9.10                                                        inverted cursor
0.4         1800        65.95               -193           0.29426                         8.20                                                        inverted cursor
0.4         1900        69.61               -217           0.46980                         7.46                                                        error rate 0.5
0.4         2000        73.28               -243           0.66044                         6.84                                                        error rate 0.5
0.5         100         2.94                1              -0.13851      -0.13854          46.74            44.03                4.5            1      settled
0.5         200         5.87                9              -0.23464      -0.23472          43.09            41.33                6.5            1      settled
0.5         300         8.81                9              -0.27847      -0.27841          40.77            39.39                8.0            2      settled
0.5         400         11.75               5              -0.29171      -0.29171          38.94            37.74                10.5           2      settled
0.5         500         14.69               -1             -0.29265      -0.29244          37.32            36.11                12.5           3      settled
0.5         600         17.63               -9             -0.28213      -0.28236          35.87            34.72                14.0           3      settled
0.5         700         20.56               -20            -0.25611      -0.25394          34.56            33.37                16.0           4      settled
0.5         800         23.50               -31            -0.23419      -0.23388          33.26            32.19                18.0           4      settled
0.5         900         26.44               -40            -0.23344      -0.23311          31.53            30.60                20.0           4      settled
0.5         1000        29.38               -44            -0.26900      -0.26705          29.05            28.15                22.0           5      settled
0.5         1100        32.32               -45            -0.33359      -0.33674          26.07            25.37                24.0           5      settled
0.5         1200        35.26               -47            -0.40038      -0.37796          23.06            22.23                25.5           6      settled
0.5         1300        38.20               -53            -0.44174                        20.28                                                       inverted cursor
0.5         1400        41.13               -61            -0.47054                        17.81                                                       error rate 0.18
0.5         1500        44.07               -71            -0.48340                        15.64                                                       inverted cursor
0.5         1600        47.01               -84            -0.46532                        13.78                                                       inverted cursor
0.5         1700        49.95               -99            -0.42150                        12.22                                                       inverted cursor
0.5         1800        52.89               -115           -0.35750                        10.92                                                       inverted cursor
0.5         1900        55.83               -133           -0.26493                        9.86                                                        inverted cursor
0.5         2000        58.76               -153           -0.14733                        9.01                                                        error rate 0.5
0.5         2100        61.70               -174           -0.01992                        8.31                                                        error rate 0.5
0.5         2200        64.64               -196           0.11954                         7.72                                                        inverted cursor
0.5         2300        67.58               -218           0.25638                         7.22                                                        inverted cursor
0.5         2400        70.52               -239           0.38573                         6.78                                                        error rate 0.5
0.5         2500        73.46               -261           0.52407                         6.38                                                        error rate 0.5
0.5         2600        76.40               -283           0.65989                         6.02                                                        error rate 0.5
==========  ==========  ==================  =============  ============  ================  ===============  ===================  =============  =====  ===============

The resulting table, at 4 MBd with background noise and NEXT from one disturber, with the equalizer's acquisition of g at gear 2:

.. list-table::
   :header-rows: 1

   * - index
     - beta
     - Q2.14
     - hex
     - cables
   * - 0
     - 0.21616
     - 3542
     - 0x0dd6
     - none, entry of index 1
   * - 1
     - 0.21616
     - 3542
     - 0x0dd6
     - 0.4 mm 100 and 200 m, 0.5 mm 100 and 200 m
   * - 2
     - 0.28824
     - 4723
     - 0x1273
     - 0.4 mm 300 m, 0.5 mm 300 and 400 m
   * - 3
     - 0.28175
     - 4616
     - 0x1208
     - 0.4 mm 400 and 500 m, 0.5 mm 500 and 600 m
   * - 4
     - 0.23436
     - 3840
     - 0x0f00
     - 0.4 mm 600 and 700 m, 0.5 mm 700, 800 and 900 m
   * - 5
     - 0.25811
     - 4229
     - 0x1085
     - 0.4 mm 800 and 900 m, 0.5 mm 1,000 and 1,100 m
   * - 6
     - 0.30656
     - 5023
     - 0x139f
     - 0.4 mm 1,000 m, 0.5 mm 1,200 m
   * - 7 to 15
     - 0.30656
     - 5023
     - 0x139f
     - none, entry of index 6

Note the following about this table:

* No cable settles beyond 37 dB of loss at 2 MHz (0.4 mm past 1,000 m, 0.5 mm past 1,200 m), where the model's SNR bound falls below about 23 dB. There the decision-directed start of the equalizer fails at the fixed phase and from the M&M lock alike. It ends with wrong decisions, an inverted cursor, a c[-1] that still moves or a solution far below the model, so indices 7 to 15 hold no measured entry and take the entry of index 6, the nearest measured one. Before the acquisition of g at gear 2 the last settled cables were 0.4 mm 800 m and 0.5 mm 1,100 m (33 dB), and indices 6 to 15 held the entry of index 5. Reference loop1 (0.5 mm, 750 m) lands in index 4, whose entry now lies 0.007 from the model's c[-1] on loop1 (-0.2414), against 0.002 before, because the 0.4 mm 700 m and 0.5 mm 900 m cables now settle and join the index, and loop2 to loop4 lie past the last settled row.
* No cable of the sweep gives index 0, because the estimate of the shortest cable is already 4.5 dB.
* Within one index beta spreads by up to 0.14 (index 1), about 20 steps at the loop1 slope, because c[-1] at the tracking phase is not a function of the estimate alone.
* The table holds for 4 MBd, the reset transmit gain and the reference noise only.

Tables for the lower rates
~~~~~~~~~~~~~~~~~~~~~~~~~~

c[-1] at the tracking phase depends on the rate, so software writes a table of the rate it runs at.
``make beta-table BETA_RATE=N`` runs the same sweep and generator at rate step N and writes ``sw/beta_table_rateN.txt``, which leaves the reset values alone.
The loss at Nyquist grows about with the root of the frequency, so the 4 MBd lengths are stretched by the root of the rate ratio, at twice the spacing to keep each sweep near two minutes.
The tables of the rates of loops 2 to 4 are committed, and the link runs at those rates write them (see the link testbench notes).

.. list-table::
   :header-rows: 1

   * - rate
     - cables
     - settled
     - indices measured
     - indices copied
   * - 2 MBd (step 3)
     - 0.4 mm 300 to 2,700 m, 0.5 mm 300 to 3,600 m, every 300 m
     - 11 of 21, none past 38 dB of loss at 1 MHz
     - 1 to 7
     - 0 (from 1), 8 to 15 (from 7)
   * - 1 MBd (step 5)
     - 0.4 mm 400 to 4,000 m, 0.5 mm 400 to 5,200 m, every 400 m
     - 15 of 23
     - 2 to 9
     - 0 and 1 (from 2), 10 to 15 (from 9)
   * - 0.5 MBd (step 7)
     - 0.4 mm 550 to 5,500 m, 0.5 mm 550 to 7,150 m, every 550 m
     - 12 of 23
     - 5 to 11
     - 0 to 4 (from 5), 12 to 15 (from 11)

The counts are those of the tables generated with the equalizer's acquisition of g at gear 2.
Before it, 2 MBd settled 10 cables (indices 1 to 5 and 7), 1 MBd 15 (indices 1 to 9) and 0.5 MBd 18 (indices 2 to 12).
With it, the 0.5 mm 1,800 m cable at 2 MBd and the 0.5 mm 3,600 m cable at 1 MBd settle as well, so index 6 at 2 MBd is measured.
The short cables do worse at the low rates: the 0.5 mm 400 m cable at 1 MBd ends 5.4 dB below the model (48.3 against 53.7 dB), and at 0.5 MBd the 0.4 mm 550 and 1,100 m and 0.5 mm 550, 1,100 and 1,650 m cables end 5 to 11 dB below the model or 0.05 from its c[-1], where they settled before.
On the 0.4 mm 550 m cable at 0.5 MBd the bit-exact equalizer ended at 44.2 dB before and 41.4 dB after the change against the model's 52.6 dB, so both lie far below the model there, and the relative step of g at gear 2 leaves the FFE at a c[-1] 0.02 further off, which gear 3 does not move back within the window.
A relative step of 2^-12 in place of 2^-9 left the same short cables unsettled.

Loop2 (0.4 mm, 1,500 m) is the last settled 0.4 mm cable of its sweep and lands in index 7.
Loop3 lies between settled cables of indices 7 and 8 (0.5 mm 2,800 and 3,200 m at 1 MBd), and loop4 between those of indices 8 and 9 (0.5 mm 3,850 and 4,400 m at 0.5 MBd).
At 0.5 MBd the 0.4 mm 4,400 m cable, which alone held index 12 before, no longer settles, so indices 12 to 15 take the entry of index 11.

The receiver model also writes its own tables from the MMSE solution (``beta_table.txt`` and ``beta_table_agc.txt`` in its output folder), which we keep for comparison with the bit-exact ones.

Slave step transient
~~~~~~~~~~~~~~~~~~~~

``slave_step.py --model DIR`` computes the echo error that a slave's own phase step leaves for the symbols after it, from the echo responses of the loop model, the shaping filter and the matched filter, over the sampling phases of one UI.
On loops 1 and 5 at 4 MBd it is -37 to -39 dB of the echo power for the first four symbols and below -49 dB from the sixth on, which the canceller specification quotes.

Level step in tracking
~~~~~~~~~~~~~~~~~~~~~~

``level_step.py`` (run from ``dv/model``) scales the far-end response of the receiver model by a level step and gives the slicer SNR at the tracking phase in three ways: with g following the level exactly and every other coefficient held, with the whole equalizer solved again, and with g held at its old value.
It also gives the gain error that alone takes the MSE to the monitor's margin threshold at the reset ``CFG_MON1.MARGIN_MSE``.
Both cases are with background and NEXT noise at 4 MBd.

.. list-table::
   :header-rows: 1

   * - case
     - step
     - g follows exactly (dB)
     - solved again (dB)
     - g held (dB)
   * - loop1, PAM-4, 33.93 dB before the step
     - +3 dB
     - 35.67
     - 35.68
     - 5.12
   * -
     - -3 dB
     - 31.73
     - 31.73
     - 8.12
   * -
     - +0.5 dB
     - 34.26
     - 34.26
     - 21.70
   * -
     - -0.5 dB
     - 33.59
     - 33.59
     - 22.19
   * - loop5, PAM-16, 44.65 dB before the step
     - +3 dB
     - 46.18
     - 46.18
     - 7.45
   * -
     - -3 dB
     - 42.63
     - 42.63
     - 10.45

A g that follows the level exactly is as good as a new solution, so a level step needs nothing but g, and the floor is a receiver that marks no beat and decides no symbol wrong.
The held g shows why the monitor marks beats during a step.
On loop1 a gain error of 0.38 dB alone reaches the PAM-4 margin threshold (24.0 dB), and on loop5 in PAM-16 0.12 dB reaches its threshold (36.3 dB).
So a 0.5 dB step in PAM-4 already drops the margin flag until g has followed, and it does so below the AGC's coarse and fine windows.
The error of a held g grows with E[(a + F)^2], the power of the FFE output at the slicer's scale, which is 1.80 on loop1 and 1.06 on loop5, because the FBF cancels the old tail in the old units.

Equalizer against the model
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make dfe-channel`` runs the bit-exact equalizer model alone on the receiver model's sampled loop, so the front end, the canceller and the timing loop play no part.
The far end sends 2-PAM for 20,000 symbols (gears 0, 1 and 2 for 4,000, 4,000 and 12,000 symbols), then PAM-4 at gear 2 for 10,000 symbols and at gear 3 to the end.
The input is scaled so that its 2-PAM mean square is the reset normalization target (2048 times 2^14), and the noise has the model's own autocorrelation at the sampling phase.
The run fails on any wrong decision in its window.
``--loop`` and ``--constellation`` pick another reference loop and data constellation, ``--pam2-gear3`` adds 2-PAM symbols at gear 3 in phase 3B before the switch, as the link has them, and ``--data-gear2`` sets the data symbols at gear 2.
After ``--`` the driver's ``reference=sign`` (or ``reference=full,K``) runs a double-precision LMS of the same structure, steps, leakage and settle shift beside the model and prints its SNR on the same symbols. At gear 2 its g takes the block's relative step, 2^-9 of g a decision, and stays at or above half of ``g_init``.
It takes ``reference_quant=C,G,B`` (fraction bits of the c, g and b that its filter reads), ``reference_settle=ffe`` (``ffe-cm1`` to keep c[-1] out, ``ffe,g`` for g as well) and ``reference_train=1`` (the sent symbols in place of its decisions).
With full error the gear 3 steps are scaled by e/K in place of sign(e), and the earlier gears keep the sign.
``--step-ratio`` prints, in place of a run, how far c[-1] moves after a phase step while slower taps hold (section Settling the FFE).

On loop 1 at 4 MBd with the reference noise and no residual echo the MMSE optimum is at -25/128 UI with 34.01 dB.
Each row below ran 1,000,000 symbols with seed 1 and measured the last 200,000, and the SNR is the PAM-4 symbol power over the mean square slicer error.
The last two rows measure symbols 60,000 to 160,000, which starts 30,000 symbols into gear 3, about where the link's window starts after data mode.

.. list-table::
   :header-rows: 1

   * - equalizer
     - SNR, dB
     - against the model, dB
     - ``DFE_CHANNEL_ARGS``
   * - reset registers
     - 33.73
     - -0.28
     - ``--symbols 1000000 -- window=200000``
   * - settling off
     - 33.34
     - -0.67
     - ``... -- settle=0 window=200000``
   * - leakage off
     - 33.74
     - -0.27
     - ``... -- leak=0 window=200000``
   * - leakage shift 16
     - 33.42
     - -0.59
     - ``... -- leak=64,16 window=200000``
   * - settling up to 4
     - 33.74
     - -0.27
     - ``... -- settle=4,16 window=200000``
   * - reset registers, 160,000 symbols
     - 33.89
     - -0.12
     - ``-- window=100000``
   * - settling off, 160,000 symbols
     - 33.50
     - -0.51
     - ``-- settle=0 window=100000``

We split the loss at the reset registers as follows:

* The FBF steps of gear 3 take 0.39 dB when they are not settled, and settling up to 3 recovers it. One level more gains 0.02 dB.
* Leakage at the reset setting (every 64 symbols, shift 18) costs 0.01 dB, where shift 16 costs 0.32 dB.
* The last 0.27 dB stays with the sign-error steps of the FFE and g at gear 3, which do not settle (Decision feedback equalizer, section Coefficient update).

Before the LMS steps were rounded symmetrically, the same driver gave 33.11 dB at the reset registers of that design (leakage shift 16, no settling).
A floored step moves a coefficient one LSB further for a negative regressor than for a positive one.
With one or two shifts more on the FBF the step of the smaller PAM-4 levels is no longer exact, and the equalizer then fell from 33.5 to about 26 dB over 300,000 symbols.
Slower steps had looked as if they did not converge for that reason.

The other word lengths and the noise's colour were ruled out with 260,000-symbol runs of an earlier format (32.81 dB at its reset registers).
Rounding c to Q2.14 costs 0.00 dB against the MMSE solution, twice the input mean square (``--norm-scale 2``) gave 32.88 dB, and white noise of the same power (``--white``) lost 1.27 dB against its own MMSE solution.

Half the input mean square (``--norm-scale 0.5``) converges far more slowly, because g must climb from 2.0 to about 3.1 and the FFE follows it.
At the reset registers it gave 25.9 dB over symbols 90,000 to 100,000, 31.1 dB at 200,000 and 33.6 dB at 400,000, and 33.73 dB over the last 200,000 of 1,000,000. Settling off is no faster.
With the acquisition of g at gear 2 (equalizer specification, coefficient update) the same run (``--norm-scale 0.5 --symbols 1000000``) gives 33.47 dB over symbols 90,000 to 100,000 and 33.76 dB over the last 100,000, because the driver's gear 2 (symbols 8,000 to 30,000) brings g to its value, and the run at the reset input scale still gives 33.73 dB over the last 200,000 of 1,000,000.

In the model link on loop 1 at the reset registers (``make model-link``, seed 1) the monitor read 33.00 dB at the master and 33.80 dB at the slave, against 32.76 and 33.09 dB before the symmetric rounding, the FBF fraction bits and settling.
With the ideal canceller (``+ideal_canceller=1``) it read 33.20 and 33.72 dB.
Over 500,000 symbols (``+traffic=500000``) it read 33.55 and 33.77 dB, with the crystals 100 ppm apart (``+ppm_master=50 +ppm_slave=-50``) 33.47 and 33.69 dB, and with the opposite offset (``+ppm_master=-50 +ppm_slave=50``) 33.35 and 33.68 dB, with no retrain in any of them.
After the merge of the beta table generated again with the equalizer before this change, the same runs gave 32.98 and 33.64 dB over 100,000 symbols and 33.58 and 33.71 dB over 500,000 symbols with the crystals 100 ppm apart.
The master's figure over the first 100,000 symbols is set by its residual echo (45.1 dB of echo return loss enhancement) and by its own phase steps.
A trial that settled the FFE as well raised the slave to 33.82 dB but took the master to 32.50 dB, and with leakage shift 16 to 31.68 dB, with its RMS jitter up to 1.85/128 UI, because the master's loop then sees c[-1] follow each of its steps more slowly.
Leakage shift 18 and 20 held data mode with no retrain on this design.

The rounded steps and the leakage move the settled c[-1] at -25/128 UI from -4002 to -4043 in Q2.14 (``g cm1`` line of the driver), so the beta table has to be generated again with this equalizer.

The remaining 0.28 dB is a known difference from the model, which takes exact MMSE coefficients where the block adapts by sign-error LMS with fixed steps (section Equalizer at high SNR).
The target stays as it is.

The monitor's SNR and the SNR from the decision words measure the same error over the same symbols.
The driver's two figures agree within 0.02 dB, but in the model link the monitor reads 0.15 to 0.18 dB above the decision words with the ideal canceller, and more at the master with the real one, so part of the monitor's figure comes from its own arithmetic.

Equalizer at high SNR
~~~~~~~~~~~~~~~~~~~~~

On loop5 at 4 MBd with the reference noise and no residual echo the MMSE optimum is at +8/128 UI with 45.12 dB, 11 dB above loop 1, so losses that are small against the noise of loop 1 show here.
We ran the driver on loop5 with 30,000 2-PAM symbols at gear 3 and the data constellation from then on at gear 3, 400,000 symbols with seed 1, and measured the last 100,000.
Every row has ``DFE_CHANNEL_ARGS="--loop loop5 --constellation 16 --symbols 400000 --pam2-gear3 30000 --data-gear2 0 -- window=100000"`` followed by the listed options, with ``--constellation 32`` for PAM-32.
The first group ran the equalizer as it stood before this change, with b at a quarter z LSB.
The double-precision rows are the ``reference`` figure of the same runs.

.. list-table::
   :header-rows: 1

   * - equalizer
     - PAM-16, dB
     - PAM-32, dB
     - options
   * - receiver model, MMSE bound
     - 45.12
     - 45.12
     -
   * - bit-exact, reset registers
     - 44.35
     - 44.34
     -
   * - FFE gear 3 shift 8
     - 44.61
     -
     - ``ffe=1,1,2,8``
   * - g gear 3 shift 12
     - 44.31
     -
     - ``g=4,5,6,12``
   * - leakage off
     - 44.33
     -
     - ``leak=0``
   * - settling up to 5
     - 44.42
     -
     - ``settle=5,16``
   * - FFE shift 8 and g shift 12
     - 44.58
     -
     - ``ffe=1,1,2,8 g=4,5,6,12``
   * - the same, settling up to 5
     - 44.66
     -
     - ``ffe=1,1,2,8 g=4,5,6,12 settle=5,16``
   * - double precision, sign error
     - 44.72
     - 44.72
     - ``reference=sign``
   * - double precision, full error at gear 3 (K = 55 z LSB)
     - 44.79
     -
     - ``reference=full,55``
   * - double precision, sent symbols in place of decisions
     - 44.72
     -
     - ``reference=sign reference_train=1``
   * - double precision, c in Q2.14 and g in Q4.12
     - 44.71
     -
     - ``reference=sign reference_quant=14,12,0``
   * - double precision, b at a quarter z LSB
     - 44.33
     -
     - ``reference=sign reference_quant=0,0,2``
   * - double precision, c, g and b as the block reads them
     - 44.32
     -
     - ``reference=sign reference_quant=14,12,2``
   * - double precision, b at 2^-3, 2^-4, 2^-5 and 2^-6 z LSB
     - 44.65, 44.70, 44.71, 44.72
     - 44.70 at 2^-4
     - ``reference=sign reference_quant=0,0,4``
   * - double precision, FFE settled
     - 45.06
     -
     - ``reference=sign reference_settle=ffe``
   * - double precision, FFE settled but c[-1]
     - 45.04
     -
     - ``reference=sign reference_settle=ffe-cm1``
   * - double precision, FFE and g settled
     - 44.93
     -
     - ``reference=sign reference_settle=ffe,g``

Two longer runs (1,000,000 symbols, last 200,000) with slower gear 3 steps did worse, 44.56 dB with ``ffe=1,1,2,10`` and 44.00 dB with ``ffe=1,1,2,10 g=4,5,6,14 settle=6,16``.
At shift 14 the g step R(u, 14) is 0 for abs(u) below 8,192, and at shift 10 the FFE step is 0 for abs(x) below 512, so these steps no longer follow the error.

We read the table as follows:

* With no wrong decision in the window, the sent symbols and the decisions are the same, so decision errors play no part.
* The double-precision LMS with the block's own steps comes within 0.40 dB of the bound, and full error gains only 0.07 dB over sign error, so the sign-error LMS itself is not the loss.
* The bit-exact equalizer stays 0.37 dB below the double-precision LMS, and the whole of that difference comes back when the double-precision filter reads b at a quarter z LSB. c and g at their visible widths cost 0.01 dB.
* Each of the 96 b taps adds its truncation, about LSB^2/12 times the level power, to the error. That is 170 z LSB^2 on PAM-16, 6 % of the error at 45 dB, and on loop 1 the same floor is 0.5 % of the error at 34 dB, which is why it cost only 0.02 dB there.
* Four fraction bits of b leave 0.02 dB of the 0.39 dB, and the equalizer keeps its stored b and its step as they are.
* Of what the double-precision LMS still loses, the FFE's gear 3 steps take 0.34 dB. Settling them with the FBF recovers it, and keeping c[-1] at its gear 3 step gives back 0.02 dB of that. Settling g as well costs 0.13 dB.
* Leakage, the g step and more settling levels of the FBF change less than 0.1 dB.

The equalizer now reads b with four fraction bits (Decision feedback equalizer, section Formats).
With it the same runs gave:

.. list-table::
   :header-rows: 1

   * - equalizer
     - loop5 PAM-16, dB
     - loop5 PAM-32, dB
     - loop 1 PAM-4, dB
   * - receiver model, MMSE bound
     - 45.12
     - 45.12
     - 34.01
   * - bit-exact, FFE not settled
     - 44.70
     - 44.70
     - 33.75
   * - double precision, sign error
     - 44.72
     - 44.72
     - 33.74
   * - FFE gear 3 shift 8
     - 44.99
     -
     -
   * - bit-exact, reset registers with the FFE settled but c[-1] (section Settling the FFE)
     - 45.03
     - 45.02
     - 33.87

The loop 1 rows ran ``DFE_CHANNEL_ARGS="--symbols 1000000 -- window=200000"``, with ``reference=sign`` for the double-precision LMS.
With the FFE not settled the bit-exact equalizer is within 0.02 dB of the double-precision LMS on both loops.

In the two-end model link (``make model-link``, seed 1, crystals +20 and -30 ppm, 100,000 symbols from 10,000 symbols after data mode) the monitor read the following, master and slave, with the SNR from the decision words in parentheses.
No run retrained.

.. list-table::
   :header-rows: 1

   * - run
     - b at a quarter z LSB
     - b at a sixteenth of a z LSB
   * - loop 1, PAM-4, model 33.93 dB
     - 33.34 (33.36) and 33.66 (33.60) dB
     - 33.39 (33.41) and 33.73 (33.64) dB
   * - loop5, PAM-16, model 44.65 dB, ``+loop=loop5 +const=3 +traffic=100000``
     - 43.02 (42.85) and 42.99 (42.74) dB, no beat marked suspect
     - 43.23 (43.09) and 43.08 (42.93) dB, no beat marked suspect
   * - loop5, PAM-32, ``+loop=loop5 +const=4 +traffic=100000``
     - 43.10 (42.91) and 42.87 (42.67) dB, 27,302 and 35,248 beats marked suspect
     - 43.25 (43.05) and 43.12 (42.93) dB, 24,535 and 25,481 beats marked suspect
   * - loop5, PAM-32, ideal canceller, ``... +ideal_canceller=1``
     -
     - 43.58 (43.29) and 43.66 (43.32) dB, 15,703 and 14,739 beats marked suspect

The link stays about 1.4 dB below the equalizer alone on loop5 even with the ideal canceller, and its 10,000-symbol blocks spread over 0.7 dB.
The master's loop 1 figure is set by its echo return loss enhancement (47.8 dB), as before.
On loop5 the canceller reaches only 39 to 42 dB on an echo 387 symbols long, and the ADC clips about 4,000 samples at the slave and 424 at the master in each window.
These parts of the loss lie outside the equalizer.
We looked for the rest of the loss with PAM-32 on loop5 and found its size but not its cause:

* With the line noise off (``+noise=0``) the link read 44.96 and 44.95 dB from the decision words, and 45.05 and 45.34 dB with the ideal canceller as well, where the equalizer alone with the noise 30 dB down (``--noise-scale 0.03 --phase 10``) reached 47.77 dB.
* With the crystals 5 ppm apart (``+ppm_master=20 +ppm_slave=15``, 64 slave steps in place of 640) the noise-free link with the ideal canceller read 45.34 and 45.29 dB, so the steps are not that floor.
* Both ends ran at PGA code 0 and normalization shift 0, with g at 1.144 against 1.517 in the equalizer alone, so x was about 1.33 times the normalization target. The equalizer alone at that scale (``--norm-scale 1.77 --phase 10``) lost 0.13 dB to the clamp of x.

With the loss left in the link, the margin flag of PAM-32 (threshold 42.4 dB) still falls hundreds of times in 100,000 symbols.
On the RTL with the wider b and the FFE not yet settled, ``make test-link_pam16`` held data mode on loop5 for 60,005 and 59,937 beats with none wrong or marked suspect, at 43.21 and 43.30 dB, and ``make test-link_pam32`` read 43.15 and 43.19 dB with 20,690 and 20,534 of its beats marked suspect.
On loop 1 ``make test-link_cold_start`` read 33.30 dB at the master and 33.75 dB at the slave.

Settling the FFE
~~~~~~~~~~~~~~~~

The FFE's gear 3 steps were the largest loss left in the equalizer alone, 0.34 dB on loop5 in the double-precision LMS.
c[-2] .. c[-23] now settle with the FBF in data mode, while c[-1] keeps its gear 3 step so that the timing loop's detector keeps its speed (Decision feedback equalizer, section Coefficient update).
In the equalizer alone this gave 45.03 and 45.02 dB on loop5 (PAM-16 and PAM-32) and 33.87 dB on loop 1, and moved the settled c[-1] by 1 LSB on loop5 and 4 LSB on loop 1, about 0.03 of what one phase step moves it, so the beta table stands.
An earlier trial that settled c[-1] as well had taken the master on loop 1 to 32.50 dB and its jitter to 1.85/128 UI.

In the model link, at the settings of the table above, it read:

.. list-table::
   :header-rows: 1

   * - run
     - FFE settled but c[-1]
   * - loop 1, PAM-4
     - 33.36 (33.35) and 33.92 (33.74) dB, master RMS jitter 0.93/128 UI (0.94 before), 3 net master steps as before
   * - loop5, PAM-16
     - 43.57 (43.29) and 43.44 (43.31) dB, no beat marked suspect
   * - loop5, PAM-32
     - 43.74 (43.37) and 43.48 (43.20) dB, 17,547 and 19,848 beats marked suspect

After a phase step c[-1] first moves to its optimum with the slow taps held, and the driver's ``--step-ratio`` gives that move as a share of its full move for one step, at the MMSE-optimal phase between -64 and +32/128 UI of the peak (``DFE_CHANNEL_ARGS="--loop loop1 --step-ratio"``).
With the FBF held, as before this change, the share is 1.22 on loop 1, 1.05 on loop5 and 1.81 to 2.10 on loops 2 to 4, so c[-1] first overshoots.
With c[-2] .. c[-23] held as well, as now, it is 0.70, 0.85 and 0.96 to 1.07.
The detector's first answer to a step therefore changes most on loop 1, where the model link showed no change in the master's jitter or steps, and the slow part of the answer lasts up to 8 times longer.
The long loops were not run with this change, because their loop runs take about an hour and loops 2 to 4 do not yet hold data mode reliably on this design.

On the RTL with this change ``make test-link_cold_start`` read 33.54 dB at the master and 33.74 dB at the slave on loop 1, both within 0.5 dB of the model's 33.93 dB, with the master's RMS jitter at 0.92/128 UI and 3 net master steps, and 110,017 and 109,936 beats in order with none wrong or marked suspect.
The master's echo return loss enhancement (48.1 dB) still misses its target.
``make test-link_pam16`` held data mode on loop5 for 60,005 and 59,938 beats with none wrong or marked suspect, at 43.73 and 43.59 dB, and ``make test-link_pam32`` read 43.73 and 43.38 dB with 17,535 and 17,664 of its beats marked suspect.
Crossed, ``make test-link_crossed_pam16`` passed (30,005 and 29,938 beats, none marked suspect, 43.30 and 43.44 dB) and ``make test-link_crossed_pam32`` marked 11,284 and 14,292 beats suspect (43.11 and 43.48 dB).

PAM-8 on loop 1 fails with and without the settled FFE, because the master marks thousands of the slave's beats suspect in the first 10,000 symbols of data, and the settled FFE costs the master some SNR there:

.. list-table::
   :header-rows: 1

   * - test
     - FFE not settled
     - FFE settled but c[-1]
   * - ``make test-link_pam8``
     - 32.59 and 33.86 dB, 4,734 beats in order of 10,000, 5,885 marked suspect
     - 32.36 and 33.87 dB, 4,762 beats in order of 10,000, 5,733 marked suspect
   * - ``make test-link_crossed_pam8``
     - 32.18 and 33.67 dB, 5,613 beats in order of 10,000, 4,800 marked suspect
     - 31.74 and 33.96 dB, 5,252 beats in order of 10,000, 5,635 marked suspect

No beat arrived wrong in these runs.

Receive-alone bisection on the long loops
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Loop3 at 1 MBd reaches no data mode in the model link, because both receive-alone equalizers stall at a slicer SNR of 12 to 13 dB.
We bisect that stage with ``make dfe-bisect DFE_BISECT_LOOP=loopN``, which runs the equalizer driver on the receiver model's receive-alone setup of one loop at its own rate.
The far end sends scrambled idle from the transmitter's scrambler and guard, and there is no echo.
The noise is the reference noise (background and NEXT from one disturber), the input is scaled to the reset normalization target, and every run starts from c = 0, b = 0 and g = 2.0.
The gears follow the sequencer's reset times (gear 1 at 4,000, gear 2 at 12,000 and gear 3 at 32,000 symbols) at the reset step shifts.
The phase is held at the M&M lock, at the tracking optimum and at the MMSE-optimal phase of the results table with NEXT.
Each run is 60,000 symbols, and the SNR is the 2-PAM symbol power over the mean square error against the sent symbol in the last 20,000.

The stages are:

* a double-precision LMS of the block's structure with the block's step sizes and no rounding, clamp or leakage, on its own decisions with the error sign, with the full error (scaled so that an error of 8 levels steps as far as its sign), and with the error sign on the sent symbols,
* the bit-exact model on its decisions and with the sent symbols in place of its decisions (``train=-1``),
* the bit-exact model with every clamp of the datapath and the coefficients removed (``unbounded=1``), on its decisions and on the sent symbols,
* the bit-exact model with a regenerated reference (``reference=1``), a copy of the far end's scrambler that loads from 23 decisions and the last 16 descrambled input bits every 256 decisions from gear 1 on, locks when at most 64 of the next 256 decisions differ from its prediction, and then stands in for the decisions.

A cell that reads "a symbol late" gives the SNR against the equalizer's own decisions, which are the sent symbols one symbol late.

.. list-table::
   :header-rows: 1

   * - loop
     - phase (steps)
     - model (dB)
     - double, sign error
     - double, full error
     - double, sent levels
     - bit-exact
     - bit-exact, sent levels
     - unbounded
     - unbounded, sent levels
     - regenerated reference
   * - loop3
     - M&M lock (6)
     - 24.62
     - 17.42
     - 14.88
     - 19.04
     - 17.25
     - 19.00
     - 17.25
     - 19.00
     - 17.25
   * - loop3
     - tracking optimum (-53)
     - 27.28
     - 3.74 (2364 wrong)
     - 2.81 (3423 wrong)
     - 22.44
     - 15.15
     - 22.32
     - 15.15
     - 22.32
     - 15.19
   * - loop3
     - MMSE-optimal (-158)
     - 28.30
     - 22.14, a symbol late
     - 17.91, a symbol late
     - 27.67
     - 22.24, a symbol late
     - 27.67
     - 22.24, a symbol late
     - 27.67
     - 22.24, a symbol late
   * - loop2
     - M&M lock (13)
     - 21.38
     - 12.88
     - 11.91
     - 13.90
     - 12.88
     - 13.84
     - 12.88
     - 13.84
     - 12.95
   * - loop2
     - tracking optimum (-62)
     - 27.12
     - 2.11 (4023 wrong)
     - 15.53, a symbol late
     - 22.18
     - 12.23
     - 22.07
     - 12.23
     - 22.07
     - 12.61
   * - loop2
     - MMSE-optimal (-169)
     - 27.98
     - 19.97, a symbol late
     - 17.46, a symbol late
     - 27.35
     - 21.87, a symbol late
     - 27.32
     - 21.87, a symbol late
     - 27.32
     - 21.87, a symbol late
   * - loop4
     - M&M lock (-5)
     - 29.55
     - 29.01
     - 27.55
     - 29.05
     - 28.96
     - 29.00
     - 28.96
     - 29.00
     - 28.96
   * - loop4
     - tracking optimum (-23)
     - 29.80
     - 29.08
     - 26.60
     - 29.21
     - 29.00
     - 29.15
     - 29.00
     - 29.15
     - 29.00
   * - loop4
     - MMSE-optimal (-131)
     - 30.75
     - 28.91, a symbol late
     - 27.55, a symbol late
     - 29.53
     - 28.89, a symbol late
     - 29.52
     - 28.89, a symbol late
     - 29.52
     - 28.89, a symbol late
   * - loop1
     - M&M lock (15)
     - 31.46
     - 31.01
     - 22.77
     - 31.04
     - 31.01
     - 31.01
     - 31.01
     - 31.01
     - 31.01
   * - loop1
     - tracking optimum (-26)
     - 33.35
     - 32.83
     - 29.24
     - 32.83
     - 32.81
     - 32.81
     - 32.81
     - 32.81
     - 32.81

We read the bisection as follows.

* Word lengths and saturation take no part. The unbounded model gives the bounded model's figure to the last digit, and the bit-exact model is within 0.2 dB of the double-precision sign-error LMS at every point.
* Decision errors are the stall. At the tracking optimum of loop2 and loop3 the decision-directed start makes 20% to 40% wrong decisions for tens of thousands of symbols and settles on a wrong solution at 12 to 15 dB with c[-1] of the wrong sign, which is the 12 to 13 dB of the link. With the sent symbols the same bit-exact equalizer makes no wrong decision after 10,000 symbols and reaches 22 dB.
* At the MMSE-optimal phase the decision-directed start settles one symbol late on loops 2 to 4. On the sent symbols it holds the right symbol there and reaches 27.3, 27.7 and 29.5 dB.
* At the M&M lock the decision-directed start opens the eye on every loop, with no wrong decision after gear 1, so a reference that loads from the decisions locks there at its first load (symbol 4,351 on loop3) and then changes nothing. At the tracking optimum of loops 2 and 3 it never loads from a correct run.
* The step schedule is the rest of the gap. On loops 2 and 3, g must climb from 2.0 to about 2.9 (the MMSE solution's g at the driver's normalization), which the gear 3 step does over hundreds of thousands of symbols, and the FFE follows it. Even on the sent symbols the equalizer at the M&M lock is 5.6 and 7.5 dB below the model after 60,000 symbols.
* Loop4 at a fixed phase comes within 0.6 to 0.8 dB of the model on its decisions, so its 1.7 to 3 dB in the link come from the closed loop and full duplex rather than from the receive-alone equalizer. Loop1 is within 0.5 dB at both phases.
* The full-error LMS at this scale is slower than the sign-error LMS everywhere, so the sign-error update is not the cause.

Runs at 100,000 symbols on loop3 at the tracking optimum separate the start of g (``make dfe-channel DFE_CHANNEL_ARGS="--loop loop3 --receive-alone --phase tracking --symbols 100000 -- ..."``):

.. list-table::
   :header-rows: 1

   * - driver options
     - SNR (dB)
   * - ``train=-1``
     - 22.69
   * - ``train=-1 g=4,5,6,6``
     - 24.82
   * - ``train=-1 g=4,5,6,6 ffe=1,1,2,4 fbf=4,5,6,8``
     - 25.70
   * - ``train=-1 ginit=11796`` (g from 2.88)
     - 26.78
   * - ``g=4,5,6,6``, on the decisions
     - 19.63
   * - ``ginit=11796``, on the decisions
     - one symbol late, 5,132 of the last 10,000 decisions wrong

The model gives 27.28 dB at that phase, so the sent symbols and the right start of g bring the equalizer within 0.5 dB in 100,000 symbols, while g at 2.0 leaves it 4.6 dB short.
On the decisions the right g alone does not help, because the start at that phase still settles on the wrong symbol.

With the regenerated reference on loop3 (``--receive-alone --idle --phase N --symbols 60000 -- reference=1``) the reference locked at symbol 4,351 at phases +6 and -26 (17.25 and 22.49 dB), at symbol 13,311 at +38 (9.24 dB), never at -58, and at -90 it locked on decisions one symbol late and trained that slip.
From the M&M lock with g from 2.88 it gave 23.47 dB over the last 20,000 of 100,000 symbols, against 18.60 dB from 2.0.
In the model link on loop3 (seed 1, g from 2.88) the same reference in the slave's phase 1 locked about 7,400 symbols into the stage and left the monitor's MSE the same to the last digit, and after the master fell silent it locked again on the silent line, because its own levels in the FBF history reproduce themselves in the decisions. We did not take it into the design.

In the model link on loop3 (seed 1, the rate's beta table, ``CFG_SEQ.MASTER_LOOP_GEAR`` at 1) the slave's equalizer in phase 1 reads 9.5 to 11.75 dB while its phase moves 265 steps in 60,000 symbols, and no data mode is reached in 300,000 symbols.
With ``CFG_DFE.G_INIT`` at 11,796 (2.88) at both ends the slave's phase 1 climbs to 17.5 dB, where g settles near 3.17 at normalization shift 3, and the slave enters phase 2 at 65,878 symbols.
The master's phase 2 then climbs to 17.75 dB by 140,000 symbols, times out at its limit, and the link retrains without data mode.
The same setting on loop2 made the slave's M&M pull on wrong decisions in phase 1 (1,139 steps by symbol 20,000), and the master's phase 2 timed out.
So the start of g alone is not a fix. Part of the gap between 17.5 dB in the link and 23.3 dB at the held lock is the input scale, because the settled g of 3.17 against 2.80 in the driver puts the link's input at about 0.78 of the target, where the driver gives 20.81 dB (``--norm-scale 0.77 -- ginit=11796``), and the rest is the closed loop's.

The rest of the gap at the M&M lock is the start of g, and it grows as the normalization leaves the input below its target, because the sign-error step of g, R(u, mu), is proportional to the input while the g it must reach is inversely proportional to it.
The gain release's relative step, 2^-9 of g a decision, does not depend on the input scale.
The runs below hold the release high over a span of symbols (``release=FROM,TO``) on the design before the acquisition rule of the equalizer specification, which makes the same step the rule at gear 2 (``make dfe-channel DFE_CHANNEL_ARGS="--loop L --receive-alone --idle --phase P --symbols 100000 --norm-scale S -- release=FROM,TO"``, SNR over the last 20,000 symbols):

.. list-table::
   :header-rows: 1

   * - loop, phase, input mean square over the target
     - reset steps (dB)
     - relative g at gear 2, ``release=12000,32000`` (dB)
     - relative g at gears 1 and 2, ``release=4000,32000`` (dB)
   * - loop1, lock, 0.6
     - 25.05
     - 30.91
     - 30.90
   * - loop2, lock, 0.6
     - 8.77
     - 14.42
     - 15.91
   * - loop2, tracking optimum, 1.0
     - 13.97
     - 25.49
     - one symbol late
   * - loop3, lock, 1.0
     - 18.60
     - 23.49
     - 23.99
   * - loop3, lock, 0.6
     - 12.08
     - 20.95
     - 23.18
   * - loop3, tracking optimum, 1.0
     - 2.55 (3,712 wrong)
     - one symbol late
     - one symbol late

From the start of the stage (``release=32000``) the relative step at the tracking optimum of loop2 and loop3 and at loop2's lock with the input at 0.6 let the FBF take over the decisions and drove g toward 0, with every decision one symbol off.
That is why the rule starts at gear 2 and holds g at or above half of ``g_init``.

Model link on the long loops
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We ran the model link on each long loop at its own rate with the rate's beta table written at both ends and ``CFG_SEQ.MASTER_LOOP_GEAR`` at 1 (``make model-link MODEL_LINK_ARGS="+loop=loopN +rate=R +cfg=CFG_BETA_0=...,CFG_SEQ.MASTER_LOOP_GEAR=1 +seed=S"``, the table's 16 entries from ``sw/beta_table_rateR.txt``), before and after the acquisition rule of g at gear 2.
The runs before it used the beta tables of that design, and the runs after it the tables generated again with the rule.
The window is the 100,000 symbols after data mode, or what is left of it before a retrain, and the model's figure is the SNR at the MMSE-optimal phase with NEXT.

.. list-table::
   :header-rows: 1

   * - loop, seed, design
     - data mode (master, slave)
     - what followed
     - slicer SNR, master and slave (model)
     - echo return loss enhancement
   * - loop2, 1, before
     - 179,226 and 179,179
     - master retrained on its margin at 228,557, 49,000 symbols into data mode
     - 24.36 and 24.68 (28.65) over the 35,000 symbols before
     - 46.5 and 50.7
   * - loop2, 1, after
     - 151,306 and 148,370
     - no retrain over 100,000 symbols, 327 master beats marked suspect
     - 25.96 and 26.71 (28.65)
     - 49.6 and 52.8
   * - loop2, 2, after
     - 147,827 and 147,795
     - no retrain over 100,000 symbols, 539 master beats marked suspect
     - 26.02 and 26.29
     - 47.7 and 52.8
   * - loop2, 3, after
     - none in 300,000 symbols
     - the master's phase 2 timed out twice at 21.5 to 22.75 dB, below the margin
     - not measured
     - not measured
   * - loop3, 1, before
     - none in 300,000 symbols
     - phase timeouts, both receive-alone stages at 9.5 to 11.75 dB
     - not measured (28.47)
     - not measured
   * - loop3, 1, after
     - none in 300,000 symbols
     - the master's phase 2 timed out twice, at 20 to 22 dB
     - not measured
     - not measured
   * - loop3, 2, after
     - 144,320 and 144,274
     - master retrained on its margin at 216,855, 72,500 symbols into data mode
     - 24.56 and 27.16 over the 62,500 symbols before
     - 46.2 and 54.9
   * - loop3, 3, after
     - none in 300,000 symbols
     - the master's phase 2 reached 22.75 dB and fell to 15 dB while its loop moved 42 steps, and timed out
     - not measured
     - not measured
   * - loop4, 1, before
     - 140,408 and 159,515
     - slave retrained on its margin at 163,518
     - not measured (29.59)
     - not measured
   * - loop4, 1, after
     - 139,918 and 139,879
     - no retrain over 100,000 symbols, 1,002 master beats marked suspect
     - 28.15 and 29.74 (29.59)
     - 49.5 and 55.5
   * - loop4, 2, after
     - 139,873 and 139,834
     - no retrain over 100,000 symbols, 1,159 master beats marked suspect
     - 28.71 and 29.80
     - 50.8 and 55.6
   * - loop4, 3, after
     - 140,035 and 139,996
     - no retrain over 100,000 symbols, 1,053 master beats marked suspect
     - 29.23 and 29.87
     - 53.4 and 55.8

On loop1 at 4 MBd the rule with the new reset table leaves the cold start at 143,496 and 143,442 symbols against 143,164 and 143,110, the slicer SNR at 33.60 and 33.66 dB against 33.34 and 33.66 dB, and the echo return loss enhancement at 48.9 and 50.2 dB against 47.8 and 50.3 dB (``make model-link``, seed 1).
The master's phase 2 of the first activation on loop2 and loop3 now reaches 20 to 23 dB, against the 23 dB that the margin asks, and where it misses, its 80,000 symbols run out. On loop4 both ends reach data mode at every seed and hold it, the slave meets its SNR and echo targets at every seed, and the master meets both at seed 3 and stays 0.9 and 1.4 dB below the model at seeds 2 and 1, with about 1,000 beats marked suspect at every seed. On loops 2 and 3 both ends stay 1.3 to 3.9 dB below the model where they reach data mode.

Data-mode loss on the long loops
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We looked for the loss of the long loops in data mode with the model link at seed 1, each loop at its own rate with the rate's beta table and ``CFG_SEQ.MASTER_LOOP_GEAR`` at 1, as in the section above.
Every run below has ``MODEL_LINK_ARGS="+loop=loopN +rate=R +cfg=CFG_BETA_0=...,CFG_SEQ.MASTER_LOOP_GEAR=1 +seed=1"`` followed by the listed plusargs.

.. list-table::
   :header-rows: 1

   * - loop, plusargs
     - slicer SNR, master and slave (dB)
     - echo return loss enhancement (dB)
     - what changes
   * - loop2
     - 24.98 and 26.27
     - 47.4 and 53.3
     -
   * - loop2, ``+ideal_canceller=1``
     - 25.21 and 26.38
     - not measured
     - no residual echo at the equalizer
   * - loop2, ``+ppm_master=0 +ppm_slave=0``
     - 24.83 and 25.12
     - 49.8 and 53.7
     - no phase steps against a crystal offset
   * - loop2, ``+cfg=...,CFG_DFE_LEAK.SETTLE_MAX=0``
     - 25.88 and 26.50
     - 46.2 and 53.1
     - the slow taps keep their gear 3 steps in data mode
   * - loop2, ``+traffic=400000``
     - 24.54 and 26.42
     - not measured
     - master retrained about 214,000 symbols into data mode
   * - loop2, ``+ppm_master=0 +ppm_slave=0 +cfg=...,CFG_KP.SHIFT_3=31,CFG_KI.SHIFT_3=31``
     - 23.94 and 24.21 over 30,000 symbols
     - 51.0 and 52.8
     - loop held at gear 3, both ends retrained about 40,000 symbols into data mode
   * - loop2, ``+noise=0``
     - 28.03 and 34.75
     - 48.3 and 55.5
     - no line noise
   * - loop3
     - 26.16 and 26.96
     - 51.9 and 54.2
     -
   * - loop4
     - 29.06 and 29.79
     - 52.9 and 55.5
     -

The ideal canceller gains 0.23 and 0.11 dB, so residual echo is not the loss on loop2.
Without the crystal offset the slave reads less, not more, so its steps are not the loss either.
Holding the loop at gear 3 leaves each end at the phase that training left, the master 15 steps earlier than with the loop running and the slave drifting on its learned frequency (406 steps in 32,000 symbols), and both ends fall to 24 dB.
Without line noise the master is held at 28 dB by its residual echo, and the slave reads 34.75 dB.
Over 400,000 symbols the slave climbs from 26.1 dB in the first 40,000 to 26.9 dB in the fifth, which is an equalizer still converging.
In the same run the master's echo return loss enhancement falls from 48.7 to 36.6 dB over 240,000 symbols, with one or two own steps in every 40,000, and the master retrains on its margin.

Fit on the link's own input
^^^^^^^^^^^^^^^^^^^^^^^^^^^

``make model-link-fit`` runs the model link with ``+dump``, which writes each end's equalizer input and decisions over the window, and then ``dv/replay/equalizer_fit.py`` on each end.
The script fits the equalizer's structure (24 FFE taps with the cursor on the oldest, 96 FBF taps on the decisions) by least squares to the window, once over the whole window and once for every 10,000 symbols.
It then runs the bit-exact equalizer from reset on the same input, three copies of the window in a row, through the driver's data schedule (20,000 symbols at gears 0 to 2, 10,000 at gear 2, then gear 3 with settling) on the link's decisions, and measures the last 100,000 symbols.
The fitted c[-1] also places the link's phase on the model's curve.

.. list-table::
   :header-rows: 1

   * - loop, end
     - link (dB)
     - least squares, whole window and per 10,000 symbols (dB)
     - bit-exact from reset on the same input (dB)
     - c[-1], link and fit
     - model at the phase of the fit (dB)
   * - loop2, master
     - 24.98
     - 27.49 and 27.66
     - 26.55
     - -0.194 and -0.140
     - 27.79 (-71 steps)
   * - loop2, slave
     - 26.27
     - 27.57 and 27.91
     - 27.27
     - -0.199 and -0.161
     - 27.82 (-67 steps)
   * - loop3, master
     - 26.16
     - 26.82 and 27.71
     - 25.21
     - -0.211 and -0.163
     - 27.48 (-64 steps)
   * - loop3, slave
     - 26.96
     - 27.51 and 28.00
     - 25.26
     - -0.210 and -0.175
     - 27.50 (-62 steps)
   * - loop4, master
     - 29.06
     - 29.49 and 30.00
     - 29.29
     - -0.174 and -0.156
     - 28.83 (-33 steps)
   * - loop4, slave
     - 29.79
     - 30.09 and 30.19
     - 29.73
     - -0.178 and -0.163
     - 28.85 (-31 steps)

The steps are counted from the pulse peak as in the results table, and the phase that the fit gives agrees with the link's measured phase against the MMSE-optimal one (-30.0 and -26.0 steps on loop2, -34.2 and -32.2 on loop3, -29.7 and -28.2 on loop4, which lie 9, 5, 11, 9, 10 and 8 steps before the tracking optimum).
On loop4 both ends see more than the model, because their cancellers reach 52.9 and 55.5 dB where the model assumes 50 dB, and loop4 is the loop most sensitive to residual echo.

We read the fit as follows.

* The signal at the equalizer input carries the model's SNR at the link's phase to within 0.3 dB on loop2 and at loop3's slave, and more than it on loop4. At loop3's master the fit over the whole window is 0.66 dB below the model, while the fits of 10,000 symbols are above it, so the master's input changes within the window. The front end, the residual echo, the ADC clipping, the jitter and the word lengths together are not the loss.
* On loop2 the link's equalizer sits 1.3 dB (slave) and 2.5 dB (master) below the fit of its own structure on its own input, and on loop3 0.55 and 0.66 dB. Its c[-1] is 0.04 to 0.05 more negative than the fit's on both loops. The timing loop holds c[-1] at -beta (0.201 on loop2), so the phase it holds is set by an equalizer that has not converged.
* The same bit-exact equalizer from reset on the same input comes within 0.2 to 0.9 dB of the fit on loops 2 and 4, so there the step sizes and the sign-error update leave less than half of the loss. On loop3 it reads 25.2 and 25.3 dB, below the link, because the link's input there is about 0.6 of the normalization target (g near 3.6) and the driver's start from g at 2.0 does not reach it in the schedule.
* What remains is the equalizer's state. Both ends enter full duplex with the receive-alone solution (2-PAM, no echo, the receive-alone phase) and adapt from then on only at gear 3, and in data mode the slow taps settle 8 times slower than that.
* On loop4 the slave is within 0.4 dB of its fit, and the master's loss comes from its own phase steps. A block with an own step reads 26.99 dB with 47.1 dB of echo return loss enhancement, against 29.5 to 29.9 dB and 58 dB in the blocks before it, and the canceller takes tens of thousands of symbols to recover.

Model and equalizer alone
^^^^^^^^^^^^^^^^^^^^^^^^^

The receiver model at the tracking optimum with other filter sizes gives the following (``make dfe-channel DFE_CHANNEL_ARGS="--loop loopN --sizes"``, the last two columns at the reset sizes).

.. list-table::
   :header-rows: 1

   * - loop
     - 24 FFE and 96 FBF taps (dB)
     - 48 and 96 (dB)
     - 24 and 160 (dB)
     - 64 and 200 (dB)
     - no residual echo (dB)
     - MMSE-optimal phase (dB)
   * - loop2
     - 27.84
     - 27.84
     - 27.91
     - 27.92
     - 28.06
     - 28.65
   * - loop3
     - 27.55
     - 27.55
     - 27.55
     - 27.55
     - 28.23
     - 28.47
   * - loop4
     - 28.89
     - 28.92
     - 28.89
     - 28.96
     - 30.72
     - 29.59

So neither the FFE's length with the cursor on its oldest tap nor the FBF's span on the long tail costs more than 0.07 dB.
The tracking optimum itself lies 0.81, 0.92 and 0.70 dB below the MMSE-optimal phase on loops 2 to 4, and the phase the link holds costs another 0.02 to 0.07 dB.
Because the window around the target is 0.5 dB, no equalizer that tracks at the tracking optimum meets the target on these loops at the model's 50 dB of echo return loss enhancement, and the link would have to reach the MMSE-optimal phase, about 105 to 108 steps earlier, where c[-1] is 1.6 to 1.9.

The bit-exact equalizer alone on loop2 with the reference noise and no residual echo (``make dfe-channel DFE_CHANNEL_ARGS="--loop loop2 --phase tracking -- reference=sign"``, 160,000 symbols, the last 100,000 measured) reads 27.93 dB at the tracking optimum against the model's 28.06 dB there, with no wrong decision.
At the MMSE-optimal phase (``--phase optimum``) it settles one symbol late at 27.73 dB against its own decisions, against the model's 28.90 dB.
The driver's double-precision LMS (``reference=sign``) first reached only 17.1 and 21.8 dB in these runs, because its g had no relative acquisition at gear 2 and climbed to only 2.2 and 2.6 in 160,000 symbols, against the block's 2.9. With gear 2's relative step of g and its floor at half the start, as in the block, it reads 27.92 and 27.65 dB, within 0.1 dB of the bit-exact equalizer, and on loop 1 it still reads 33.74 dB (``--symbols 1000000 -- reference=sign window=200000``), as in the table of section Equalizer against the model.

Re-acquisition at the start of full duplex
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

To size the share of the equalizer's state, we ran the model link with a scratch change of the sequencer model that is not in the repository.
It sets the equalizer's gear to 2 for the first 10,000 symbols of each end's first full-duplex phase (3A at the slave, 3B at the master), while the detector, the loop and the canceller keep gear 3.
The second variant does this at the slave alone.

.. list-table::
   :header-rows: 1

   * - loop
     - design (dB)
     - gear 2 at both ends (dB)
     - gear 2 at the slave (dB)
   * - loop2
     - 24.98 and 26.27
     - 26.78 and 27.70 in the first 10,000 symbols, then the master steps later 2 to 3 times every 10,000 symbols, falls to 23.27 dB and retrains about 50,000 symbols into data mode
     - 23.95 and 26.59 over 31,000 symbols, then the master retrains
   * - loop3
     - 26.16 and 26.96
     - 26.64 and 27.69 in the first 10,000 symbols, then the master steps later 8 times, falls to 23.65 dB and retrains about 45,000 symbols into data mode
     - 25.27 and 27.80, no retrain
   * - loop4
     - 29.06 and 29.79
     - 27.62 and 29.89, no retrain, the master's own step comes in the second block
     -

The slave gains 1.4 dB on loop2 and 0.7 to 0.8 dB on loop3 and ends within 0.15 dB of the model at its tracking optimum or above it, which confirms the equalizer's state as the cause at the slave.
At the master the converged equalizer moves the zero of the detector, so the master's loop steps later toward the tracking optimum. On loop2 every step costs its canceller echo return loss enhancement (50 down to 43 dB over the window) and SNR until the margin falls. On loop3 the SNR falls with the steps while the echo return loss enhancement holds 52 to 55 dB, which we have not explained.
So the change is not in the design. A re-acquisition needs the master's loop and its canceller's step handling to follow it, and the master would still need the MMSE-optimal phase to meet the target.

Gear 2 through the receive-alone stage
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A receive-alone stage ends on its settle rule, about 41,500 to 43,500 symbols after the far end's signal appears, and that rule does not wait for gear 3.
With ``gear_time_3`` at 48,000 (``+cfg=...,CFG_GEAR_TIME3=48000``) the stage's equalizer therefore adapts at gear 2 from 12,000 symbols to the end of the stage and never at gear 3, while full duplex and data mode keep gear 3.
The beta tables were not generated again for this schedule.

.. list-table::
   :header-rows: 1

   * - loop, seed
     - data mode (master)
     - slicer SNR, master and slave (dB)
     - echo return loss enhancement (dB)
     - phase from the MMSE-optimal one (steps)
     - what followed
   * - loop2, 1
     - 152,495
     - 27.42 and 27.73
     - 50.1 and 53.2
     - -19.4 and -20.4
     - no beat marked suspect, master RMS jitter 1.99/128 UI against 0.64
   * - loop2, 2
     - 153,378
     - 27.56 and 27.83
     - 49.9 and 53.0
     - -19.9 and -20.4
     - no beat marked suspect, master RMS jitter 1.31/128 UI
   * - loop3, 1
     - none in 300,000 symbols
     - not measured
     - not measured
     - not measured
     - the slave retrained on a burst 4,800 and 12,900 symbols into its phase 3A in the two activations
   * - loop3, 2
     - 268,436, second activation
     - 27.34 and 27.64
     - 54.6 and 54.8
     - -28.1 and -27.5
     - the slave retrained on a burst 12,500 symbols into its phase 3A in the first activation, and the second activation marked 66 and 711 beats suspect
   * - loop2, 3
     - 155,616
     - 24.75 and 27.20 over 53,000 symbols
     - 48.7 and 52.8
     - -16.9 and -21.1
     - the master stepped earlier 7 times and retrained on its margin about 63,000 symbols into data mode (the design reached no data mode at this seed)
   * - loop2, 1, master alone (``+cfg_master=CFG_GEAR_TIME3=48000``)
     - 151,360
     - 27.51 and 25.72
     - 47.1 and 52.0
     - -19.5 and -25.9
     - master RMS jitter 0.94/128 UI
   * - loop3, 1, master alone
     - none in 300,000 symbols
     - not measured
     - not measured
     - not measured
     - the master's phase 2 timed out in both activations
   * - loop4, 1
     - 140,996
     - 27.92 and 29.84
     - 48.5 and 55.6
     - -26.1 and -26.9
     - the master stepped earlier 6 times, 979 beats marked suspect
   * - loop4, 2
     - 140,584
     - 27.83 and 29.99
     - 48.0 and 55.6
     - -25.9 and -26.6
     - the master stepped earlier 4 times, 1,045 beats marked suspect (the design read 28.71 and 29.80 dB at this seed)

On loop2 at seeds 1 and 2 both ends end at the tracking optimum (-21 steps from the MMSE-optimal fraction) and within 0.01 to 0.42 dB of the model there, so the equalizer's share of the loss is gone and only the tracking optimum's 0.81 dB remains. At seed 3 the master's loop walked earlier and the master retrained.
With the master's stage alone at gear 2 on loop2 the master gains 2.5 dB and the slave does not, so each end's own receive-alone stage sets its SNR in data mode.
Where loop3 reaches data mode (seed 2, second activation) the master reads 0.21 dB below and the slave 0.09 dB above the model at its tracking optimum (27.55 dB).
On loop4 the master's loop walks earlier instead and pays with its canceller, as the re-acquisition above did later, and on loop3 the first entry into full duplex fails at both seeds.
Every change of the equalizer's state moves the zero of the detector against the beta table, which was measured at the reset schedule, and the master's steps then cost echo return loss enhancement.
A schedule change therefore has to come with tables generated at that schedule, and we did not take one into the design.

At seed 2 on loop2 (``+seed=2``) the design reads 24.85 and 26.16 dB, and the fit of its window gives 26.91 and 27.81 dB over the whole window (27.67 and 27.97 dB per 10,000 symbols), with the link's c[-1] at -0.191 and -0.201 against the fit's -0.141 and -0.162, so seed 2 shows the same equalizer state as seed 1.

Loss by loop
^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - loop, end
     - link (dB)
     - model at the MMSE-optimal phase (dB)
     - tracking optimum against it (dB)
     - equalizer state and steps (dB)
     - residual echo and front end (dB)
   * - loop2, master
     - 24.98
     - 28.65
     - -0.86
     - -2.51
     - -0.30
   * - loop2, slave
     - 26.27
     - 28.65
     - -0.83
     - -1.30
     - -0.25
   * - loop3, master
     - 26.16
     - 28.47
     - -0.99
     - -0.66
     - -0.66
   * - loop3, slave
     - 26.96
     - 28.47
     - -0.97
     - -0.55
     - +0.01
   * - loop4, master
     - 29.06
     - 29.59
     - -0.76
     - -0.43 from its own steps
     - +0.66
   * - loop4, slave
     - 29.79
     - 29.59
     - -0.74
     - -0.30
     - +1.24

The tracking column is the model at the link's own phase against the MMSE-optimal phase, the equalizer column the link against the least-squares fit of the whole window, and the last column the fit against the model at the link's phase.

Checks
------

.. list-table::
   :header-rows: 1

   * - script
     - checks
   * - ``channel.py``
     - reciprocity (AD - BC = 1) and symmetry (A = D) of every line, the stable line formula against ABCD, insertion loss at 1 MHz within 0.5 dB of the attenuation alpha l, energy before t = 0, far-end energy before half the propagation delay below -50 dB, far-end truncation losing less than -50 dB of energy, no DC through the transformers, the pulse spectrum at 1 MHz (or a quarter of a lower rate) against the transfer function and its loss at 1 MHz against the two-port formula, echo between -20.5 dB and -9.5 dB, file round trip
   * - ``noise.py``
     - symmetric FIRs, PSD within 0.5 dB of the target down to 30 dB below its peak and within -40 dB of the peak elsewhere, variance within 0.2 dB of the PSD integral, white variance against the Butterworth noise bandwidth, NEXT rising 4.5 dB an octave, unit burst filter, a non-empty burst schedule
   * - ``receiver.py``
     - symmetric shaping filter used as its own matched filter, filter sizes, the noise FIRs of ``noise.py`` run through the matched filter against the autocorrelation the model uses at every loop rate (power within 0.1 dB), MMSE inside (0, 1) at every phase, an M&M zero near the peak, a feasible phase on every loop, both optima inside the sweep, defined slopes, both optima below the infinite DFE bound, the Monte-Carlo MSE at both, every beta inside Q2.14
   * - ``beta_sweep.py``
     - an M&M lock and a tracking instant after the first DAC word for every cable
   * - ``beta_table.cpp``
     - exits non-zero on a missing or unreadable file and when no cable settles

The run times below were taken on an 8-core machine shared with other work, at a load average of 15 to 19.

.. list-table::
   :header-rows: 1

   * - run
     - time (s)
   * - ``channel.py``, all eight rates
     - 82
   * - ``channel.py --rates 0,1``, as the link build runs it
     - 16
   * - ``noise.py``
     - 13
   * - ``receiver.py --skip-beta``
     - 18 to 40
   * - ``receiver.py`` with the beta sweep, either noise
     - 171

Limits
------

* The cable annex is cited by its title, because we could not check its clause number against a copy of the standard.
* Beta and the optima are for the reset values of the transmit gain, the constellation and the AGC power target. ``--tx-gain`` and ``--constellation`` rerun the model for other settings.
* The residual echo floor assumes the required 50 dB of echo return loss enhancement. A canceller that does better sees less.
* The SNR is the MMSE bound of the block's equalizer structure, with exact coefficients.
  The block rounds its coefficients (c in Q2.14, b in sixteenths of a z LSB) and adapts them by sign-error LMS, and both count against the 0.5 dB window (section Equalizer against the model).
* Feasibility takes g at the normalization that makes it largest. A phase that fails only there may still fit at the shift a given training latches.
* The path uses the MMSE solution at each step, not an LMS equalizer that follows the phase as it moves.
