Arithmetic
==========

This chapter fixes every fixed-point step of the signal path, so that the
reference model's bit-exact mode and the RTL compute the same records. The
double-precision mode of the model follows the same steps without rounding or
saturation. Unless a step says otherwise, a right shift by s with rounding
means ``(x + 2^(s-1)) >> s`` with an arithmetic shift (round half up), and
saturation to a signed width W clips to [-2^(W-1), 2^(W-1) - 1].

Sequences
---------

The Zadoff-Chu root sequence of length L (139, 571, 839 or 1151) and root u is

    x_u(i) = exp(-j·π·u·i·(i+1) / L),  i = 0 … L-1

and preamble v of that root is x_u((n + C_v) mod L) ("5G/NR - Initial
Access/RACH", the preamble sequence). Its discrete Fourier transform is

    X_u(k) = Σ_n x_u(n)·exp(-j·2π·n·k / L) = X_u(0)·x_u*(q·k mod L)

with q = u^-1 mod L. Sequence element k is carried on subcarrier
``BIN[f] + k`` of frequency occasion f.

Formats at unit boundaries
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Signal
     - Format
     - Meaning
   * - Stream input
     - s16 I and Q
     - As received.
   * - Decimated samples (``bx_data``)
     - s16 I and Q
     - Band extraction output.
   * - Input ring
     - s20 I and Q
     - Sum over repetitions.
   * - Transform input (``fin_data``)
     - s18 I and Q, exponent
     - Value times 2^fin_exp.
   * - Transform output (``fout_data``)
     - s18 I and Q, exponent
     - Value times 2^fout_exp.
   * - Root sequence (``rg_data``)
     - s16 I and Q
     - Unit-magnitude phasor scaled by 2^15 - 1.
   * - Profile (``pb_rd_data``)
     - u32, exponent
     - Power times 2^pf_exp.
   * - Record powers
     - u32, exponent
     - Power times 2^EXP.
   * - Record delay
     - u24
     - 1/16 sample at 122.88 Msps.

.. include:: arith/band_extract.rst

.. include:: arith/cp_window.rst

.. include:: arith/fft.rst

.. include:: arith/corr_path.rst

.. include:: arith/root_gen.rst

.. include:: arith/detector.rst

.. include:: arith/cancellation.rst
