Canceller
=========

``ipr_canceller`` carries out the cancellation phase of an occasion with
``K`` above zero (:doc:`../interface`, Successive cancellation). Its
arithmetic is given in :doc:`../arithmetic` (Successive cancellation) and its
time limit, T_X, in :doc:`../timing`. It sits in ``ipr_top`` beside
``ipr_corr_path``, shares the store's read port and the root generator with
the correlator, and writes the store through a second write port of the
correlation path. The correlator and the
canceller never work at the same time, because the canceller starts only
after the correlator's last first-search read of the occasion and the
correlator starts the second search only after the canceller is done.

.. list-table:: Canceller ports
   :header-rows: 1
   :widths: 26 10 64

   * - Port
     - Dir
     - Meaning
   * - ``cx_rd_tag``, ``cx_rd_hdr``
     - out, in
     - Context header read (format ``IPR_HX_*``), data one clock after the
       tag.
   * - ``cf_valid``, ``cf_tag``
     - in
     - One-clock pulse: the correlator's last first-search read of the
       occasion has left the store.
   * - ``sel_valid``, ``sel_ready``, ``sel_tag``, ``sel_fo``, ``sel_slot``,
       ``sel_hit``, ``sel_root``, ``sel_pos``, ``sel_last``
     - in, out
     - Selection slots from the detector, F·K of them an occasion in the
       order (frequency occasion, slot). ``sel_slot`` is j - 1,
       ``sel_hit`` is low for an empty slot, ``sel_root`` is r_j,
       ``sel_pos`` is x_j (m + 8 bits used) and ``sel_last`` marks the
       occasion's last slot.
   * - ``rg_req_*``, ``rg_valid``, ``rg_ready``, ``rg_data``, ``rg_last``
     - out, in
     - Root sequence requests and beats, as between the correlator and the
       root generator.
   * - ``st_rd_en``, ``st_rd_half``, ``st_rd_stream``, ``st_rd_addr``,
       ``st_rd_data``
     - out, in
     - Store reads, one word of every sub-bank, data five clocks later.
   * - ``st_wr_en[3:0]``, ``st_wr_half``, ``st_wr_stream``, ``st_wr_addr``,
       ``st_wr_data``
     - out
     - Store writes, one enable, address and word a sub-bank, all of one
       stream and half.
   * - ``sh_valid``, ``sh_tag``, ``sh_fo``, ``sh_stream``, ``sh_value``
     - out
     - The residual's normalisation shift of one (frequency occasion,
       stream), after its last write has been issued.
   * - ``done_valid``, ``done_tag``
     - out
     - One-clock pulse after the last shift of the occasion and after its
       last write has reached the store.

The canceller takes an occasion when both its ``cf`` pulse and its last
selection slot have arrived, in either order, and finishes it before it
takes the next. The time from the later of the two to ``done_valid`` is at
most T_X and does not depend on the data.
