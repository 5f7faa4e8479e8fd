Register file tests
===================

The register tests run one ``gdf_top`` in a C++ harness under Verilator and reach the register file through its APB port only.
They are written from the interface document and the software register header, without the register file's RTL.
The harness reads ``sw/gdf_regs.h`` when a test starts and takes every register's offset, entry count, access type, reset values and field masks from it, so a row added to the register map is tested without a change to the harness.
A line of the header that the reader does not recognize stops the test with a failure, and a few values read at run time are compared with the same macros as the compiler sees them.

The front end is a stub that keeps time.
It gives ADC and DAC strobes a quarter symbol apart at the rate on ``o_afe_rate``, acknowledges every phase step three cycles after its request and drives a sample that each test chooses.
There is no far end, so the streams never open.
In every cycle the harness checks that ``o_pready`` and ``o_phase_req`` are low while ``i_rst_n`` is low, and that ``o_tx_tready``, ``o_rx_tvalid`` and ``o_link_up`` stay low.
The width of ``i_paddr`` is read from the built model and given to the harness as ``+paddr_width``, and the unmapped sweep covers the whole address space of that width.

Tests
-----

Every test starts with a hard reset in which the bus holds an access phase, and its first read has its setup phase in the last reset cycle, so its access phase is the first cycle after reset.
Every transfer is checked for its wait states (one, two for a read of the snapshot window), ``o_pslverr`` and, with an error, zero read data.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``regs_reset``
     - ID in the first cycle after reset and at every byte offset, every saturation counter zero after a full-scale ADC square during reset, the reset value of every register and array entry from the header, reserved bits of the hardware registers, the quiet state, ``AGC.PGA_CODE`` against ``o_pga_code``, g at ``G_INIT`` with c[-1] and the phase count at zero, then ``GAIN`` read back to back from the first cycle after a hard and after a soft reset, zero in every read before the first decision and g at ``G_INIT`` with c[-1] at zero in the first read after it (the decision is placed 67 cycles after the strobe of the 24th selected sample, from the front end's, canceller's and equalizer's latencies)
   * - ``regs_access``
     - every RW register with five patterns and all 16 strobe patterns against a model, the constellation code above 4 stored as 4, refused writes to RO and RC registers, W1P reads, W1C writes of ones, every unmapped word (read and write, random byte offset, with and without idle cycles) and every RW register unchanged after them, then 2,000 random back-to-back and waited transfers against the model
   * - ``regs_irq``
     - a software retrain sets ``IRQ_STATUS.RETRAIN`` and a cause of its own with the quiet state, ``o_irq`` in the cycle after enable, mask and clear, writes of zero and strobed-off writes keep the bit, a snapshot (busy at once, zero reads while it runs, ``SNAP_DONE`` and ``o_irq``), every snapshot word after reset (g at ``G_INIT``, every other word zero), a request during a capture ignored, a command with its strobe low ignored, and a capture ended by a soft reset (no ``SNAP_DONE``, a zero read inside the soft reset, the words kept)
   * - ``regs_apply``
     - a master in phase 1, a shadow write that leaves ``ACTIVE`` alone, apply (``ACTIVE`` copied, retrain event, a third cause, quiet state, a silent DAC, ``o_afe_rate`` held for seven receive symbols and following within twelve), an apply that changes nothing still retrains, and back to the reset values
   * - ``regs_sat``
     - ``SAT_TX_DAC`` at the largest transmit gain against the clamped words seen on ``o_dac_data``, read-to-clear, a refused write, then ``SAT_RX_DC`` with back-to-back reads and refused writes during a full-scale square against an independent model of the gain undo and DC removal, the counter stopping at 65535, a read of the saturated counter losing nothing after it
   * - ``regs_soft_reset``
     - soft resets with the other ``CTRL`` bits set and a ``CTRL`` write inside one, all ignored, a command acting in the last soft reset cycle ignored and one acting in the cycle after taken, configuration, ``ACTIVE`` and the interrupt status kept, the reset cause and the quiet state, no retrain event and no saturation counted across a soft reset (``SAT_EC_STEP`` is left to ``regs_reset``), and a read in the first cycle after it

Results
-------

Run with ``make test-regs_reset`` and the other five targets on one seed.

.. list-table::
   :header-rows: 1

   * - test
     - checks
     - result
   * - ``regs_reset``
     - 2,434
     - pass
   * - ``regs_access``
     - 24,752
     - pass
   * - ``regs_irq``
     - 2,443
     - pass
   * - ``regs_apply``
     - 369
     - pass
   * - ``regs_sat``
     - 8,527
     - pass, 2,853 clamped DAC words and 67,660 clamped DC-free samples counted
   * - ``regs_soft_reset``
     - 470
     - pass

In the coverage report of the CI run on commit 7d0d539, with every test merged, every line and branch of the register file is covered (260 lines, 287 branches).

Where the design and the interface document differ, the document decides, and this run finds no such difference.

Limits
------

* With no far end the streams never open, so ``DATA_UP``, ``RX_OVERFLOW`` and ``TX_UNDERRUN`` are never set and ``TX_UNDERRUN_COUNT``, ``RX_OVERFLOW_COUNT`` and ``TX_FLUSH_COUNT`` never count.
  For these the tests check the reset value, the access type and that writes of ones set nothing.
  ``BURST_START`` is not provoked either.
* A W1C that meets a new event of the same bit is not placed on purpose, because the event's cycle is not visible at the ports.
* The read that meets an increment of an unsaturated counter is checked by the sum of back-to-back reads, which must equal the model's count exactly.
  For the read of a saturated counter the events before it are checked to within four of the model, because the pipeline from the ADC strobe to the counter is not given at the ports.
* The interface document gives no codes for ``STATUS.CAUSE``, so the tests check only that the reset, a software retrain and an apply give three different causes and that a soft reset gives the reset cause.
* ``o_afe_rate`` is checked to hold for seven receive symbols after an apply and to follow within twelve, since the tick that takes the apply is not visible.
