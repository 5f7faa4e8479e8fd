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

The link tests compare their slicer SNR with the row of the loop and noise they run, ``snr_dB`` at the tracking optimum or ``feasible_snr_dB`` at the MMSE-optimal phase, whichever the block tracks.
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

The beta table comes from a sweep of both gauges at 4 MBd in 50 m steps, up to 68 dB of loss at 2 MHz.
The default run uses background noise only, and ``--beta-noise white+next`` repeats the sweep with the NEXT source added.
For every length we take c[-1] at the MMSE-optimal phase, so beta = -c[-1] makes c[-1] + beta zero there.
Each index gets the beta of each gauge interpolated at the centre of its 4 dB bin, and the table holds the mean of the two gauges.
The values are in the c[-1] format (Q2.14, 16 bits).

.. list-table::
   :header-rows: 1

   * - index
     - loss at 2 MHz (dB)
     - beta, background
     - Q2.14
     - hex
     - beta, with NEXT
     - Q2.14
     - hex
   * - 0
     - 0 to 4
     - 0.27503
     - 4506
     - 0x119a
     - -0.54319
     - -8900
     - 0xdd3c
   * - 1
     - 4 to 8
     - 0.48754
     - 7988
     - 0x1f34
     - 0.25303
     - 4146
     - 0x1032
   * - 2
     - 8 to 12
     - 0.58236
     - 9541
     - 0x2545
     - 0.28847
     - 4726
     - 0x1276
   * - 3
     - 12 to 16
     - 0.61580
     - 10089
     - 0x2769
     - 0.29074
     - 4763
     - 0x129b
   * - 4
     - 16 to 20
     - 0.63352
     - 10380
     - 0x288c
     - 0.27319
     - 4476
     - 0x117c
   * - 5
     - 20 to 24
     - 0.63269
     - 10366
     - 0x287e
     - 0.24150
     - 3957
     - 0x0f75
   * - 6
     - 24 to 28
     - 0.61474
     - 10072
     - 0x2758
     - 0.22522
     - 3690
     - 0x0e6a
   * - 7
     - 28 to 32
     - 0.64595
     - 10583
     - 0x2957
     - 0.24882
     - 4077
     - 0x0fed
   * - 8
     - 32 to 36
     - 0.71209
     - 11667
     - 0x2d93
     - 0.30640
     - 5020
     - 0x139c
   * - 9
     - 36 to 40
     - 0.76623
     - 12554
     - 0x310a
     - 0.36329
     - 5952
     - 0x1740
   * - 10
     - 40 to 44
     - 0.81281
     - 13317
     - 0x3405
     - 0.39737
     - 6510
     - 0x196e
   * - 11
     - 44 to 48
     - 0.84289
     - 13810
     - 0x35f2
     - 0.39894
     - 6536
     - 0x1988
   * - 12
     - 48 to 52
     - 0.85529
     - 14013
     - 0x36bd
     - 0.35249
     - 5775
     - 0x168f
   * - 13
     - 52 to 56
     - 0.82514
     - 13519
     - 0x34cf
     - 0.25879
     - 4240
     - 0x1090
   * - 14
     - 56 to 60
     - 0.77807
     - 12748
     - 0x31cc
     - 0.11972
     - 1961
     - 0x07a9
   * - 15
     - 60 and above
     - 0.71235
     - 11671
     - 0x2d97
     - -0.04680
     - -767
     - 0xfd01

The table holds for 4 MBd only, because the index and the beta both depend on the rate, and so it serves loop1 and loop5.
It also depends on the noise.
With NEXT the optimum moves earlier and c[-1] there is about half as large, so the phase target must be measured with the noise its table was made for.
On the 50 m 0.5 mm loop with NEXT the MMSE-optimal phase jumps to -106 steps, where c[-1] is 1.98, while its neighbours in the sweep stay near the peak.
Index 0 of both tables with NEXT, and index 1 of the one indexed by the AGC, blend that loop with its neighbours and are not a usable beta.

Index from the AGC
~~~~~~~~~~~~~~~~~~

The block does not measure the loss at Nyquist.
gdf_agc indexes the table with its attenuation estimate, the receive-alone power deficit against a full-scale sine at the ADC, referred to the line.
The model computes the same quantity from the far-end 2-PAM signal and the noise at the ADC.

.. list-table::
   :header-rows: 1

   * - loop
     - AGC attenuation (dB)
     - index
     - beta at the MMSE-optimal phase, background
     - beta at the MMSE-optimal phase, with NEXT
   * - loop1
     - 17.27
     - 4
     - 0.63235
     - 0.24143
   * - loop2
     - 27.12
     - 6
     - 0.28661
     - -1.80996
   * - loop3
     - 31.49
     - 7
     - -1.98275
     - -1.63623
   * - loop4
     - 35.90
     - 8
     - -1.97939
     - -1.89054
   * - loop5
     - 8.70
     - 2
     - 0.39321
     - 0.19889

Loops 2 to 4 fall on indices 6 to 8.
With NEXT the 4 MBd table holds 0.40, 0.13 and -0.31 there, the betas of 4 MBd loops of the same attenuation, while those loops need -1.81, -1.64 and -1.89 at their own rates.
Loops at other rates therefore need tables of their own.
The model writes a second 4 MBd table indexed by the AGC's estimate, ``beta_table_agc.txt``.
Above 34 dB, past the longest loop of the sweep, its entries hold the last value.

.. list-table::
   :header-rows: 1

   * - index
     - AGC attenuation (dB)
     - beta, background
     - Q2.14
     - hex
     - beta, with NEXT
     - Q2.14
     - hex
   * - 0
     - 0 to 4
     - 0.25426
     - 4166
     - 0x1046
     - -0.93130
     - -15258
     - 0xc466
   * - 1
     - 4 to 8
     - 0.25426
     - 4166
     - 0x1046
     - -0.93130
     - -15258
     - 0xc466
   * - 2
     - 8 to 12
     - 0.50811
     - 8325
     - 0x2085
     - 0.26092
     - 4275
     - 0x10b3
   * - 3
     - 12 to 16
     - 0.62037
     - 10164
     - 0x27b4
     - 0.29072
     - 4763
     - 0x129b
   * - 4
     - 16 to 20
     - 0.62279
     - 10204
     - 0x27dc
     - 0.23553
     - 3859
     - 0x0f13
   * - 5
     - 20 to 24
     - 0.70446
     - 11542
     - 0x2d16
     - 0.30538
     - 5003
     - 0x138b
   * - 6
     - 24 to 28
     - 0.83395
     - 13663
     - 0x355f
     - 0.39626
     - 6492
     - 0x195c
   * - 7
     - 28 to 32
     - 0.75657
     - 12396
     - 0x306c
     - 0.12762
     - 2091
     - 0x082b
   * - 8
     - 32 to 36
     - 0.61977
     - 10154
     - 0x27aa
     - -0.30706
     - -5031
     - 0xec59
   * - 9
     - 36 to 40
     - 0.61655
     - 10102
     - 0x2776
     - -0.31988
     - -5241
     - 0xeb87
   * - 10
     - 40 to 44
     - 0.61655
     - 10102
     - 0x2776
     - -0.31988
     - -5241
     - 0xeb87
   * - 11
     - 44 to 48
     - 0.61655
     - 10102
     - 0x2776
     - -0.31988
     - -5241
     - 0xeb87
   * - 12
     - 48 to 52
     - 0.61655
     - 10102
     - 0x2776
     - -0.31988
     - -5241
     - 0xeb87
   * - 13
     - 52 to 56
     - 0.61655
     - 10102
     - 0x2776
     - -0.31988
     - -5241
     - 0xeb87
   * - 14
     - 56 to 60
     - 0.61655
     - 10102
     - 0x2776
     - -0.31988
     - -5241
     - 0xeb87
   * - 15
     - 60 and above
     - 0.61655
     - 10102
     - 0x2776
     - -0.31988
     - -5241
     - 0xeb87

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
  The block rounds its coefficients (c in Q2.14, b in whole z LSB) and adapts them by sign-error LMS, and both count against the 0.5 dB window.
  At the reset gear-3 shift of 14, a c step is at most one stored LSB (2^-22) while the equalizer input stays below 2^14, against a visible LSB of 2^-14, so the rounding is the larger of the two.
* Feasibility takes g at the normalization that makes it largest. A phase that fails only there may still fit at the shift a given training latches.
* The path uses the MMSE solution at each step, not an LMS equalizer that follows the phase as it moves.
