`include "ipr_defs.vh"

module tb_sc_extract;
  import corr_tb_pkg::*;

  localparam int TW = `IPR_TAG_W;
  localparam int CXW = `IPR_CX_W;
  localparam int WATCHDOG = 400000;
  localparam int STORE_LAT = 5;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  reg                        fout_valid = 1'b0;
  reg [8*`IPR_FFT_OUT_W-1:0] fout_data;
  reg [  4*`IPR_BIN_W-1:0]   fout_bin;
  reg                        fout_first;
  reg                        fout_last;
  reg [            TW-1:0]   fout_tag;
  reg [               2:0]   fout_stream;
  reg [               3:0]   fout_log2n;
  reg [    `IPR_EXP_W-1:0]   fout_exp;

  wire [ TW-1:0] sc_rd_tag;
  reg  [CXW-1:0] sc_rd_hdr;
  reg  [CXW-1:0] header [16];
  always @(posedge clk) sc_rd_hdr <= header[sc_rd_tag];

  wire [      3:0] st_wr_en;
  wire [      3:0] st_wr_half;
  wire [      2:0] st_wr_stream;
  wire [   40-1:0] st_wr_addr;
  wire [  4*36-1:0] st_wr_data;
  reg              st_rd_en = 1'b0;
  reg              st_rd_half;
  reg  [      2:0] st_rd_stream;
  reg  [      9:0] st_rd_addr;
  wire [  4*36-1:0] st_rd_data;

  wire        sx_valid;
  wire [ 3:0] sx_tag;
  wire [ 2:0] sx_stream;
  wire        sx_half;
  wire        sx_double;
  wire        sx_first;
  wire [39:0] sx_shift;
  wire [ 7:0] sx_exp;
  reg         rel_valid = 1'b0;
  reg         rel_half;
  reg         rel_double;

  ipr_sc_extract dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .fout_valid  (fout_valid),
      .fout_data   (fout_data),
      .fout_bin    (fout_bin),
      .fout_first  (fout_first),
      .fout_last   (fout_last),
      .fout_tag    (fout_tag),
      .fout_stream (fout_stream),
      .fout_log2n  (fout_log2n),
      .fout_exp    (fout_exp),
      .sc_rd_tag   (sc_rd_tag),
      .sc_rd_hdr   (sc_rd_hdr),
      .st_wr_en    (st_wr_en),
      .st_wr_half  (st_wr_half),
      .st_wr_stream(st_wr_stream),
      .st_wr_addr  (st_wr_addr),
      .st_wr_data  (st_wr_data),
      .sx_valid    (sx_valid),
      .sx_tag      (sx_tag),
      .sx_stream   (sx_stream),
      .sx_half     (sx_half),
      .sx_double   (sx_double),
      .sx_first    (sx_first),
      .sx_shift    (sx_shift),
      .sx_exp      (sx_exp),
      .rel_valid   (rel_valid),
      .rel_half    (rel_half),
      .rel_double  (rel_double)
  );

  ipr_spec_store u_store (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_en    (st_wr_en),
      .wr_half  (st_wr_half),
      .wr_stream(st_wr_stream),
      .wr_addr  (st_wr_addr),
      .wr_data  (st_wr_data),
      .cx_wr_en    (4'd0),
      .cx_wr_half  (1'b0),
      .cx_wr_stream(3'd0),
      .cx_wr_addr  ({4 * `IPR_SPEC_ADDR_W{1'b0}}),
      .cx_wr_data  ({8 * `IPR_FFT_OUT_W{1'b0}}),
      .rd_en    (st_rd_en),
      .rd_half  (st_rd_half),
      .rd_stream(st_rd_stream),
      .rd_addr  (st_rd_addr),
      .rd_data  (st_rd_data)
  );

  ipr_corr_store_chk u_store_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_en    (st_wr_en),
      .wr_half  (st_wr_half),
      .wr_stream(st_wr_stream),
      .wr_addr  (st_wr_addr),
      .rd_en    (st_rd_en),
      .rd_half  (st_rd_half),
      .rd_stream(st_rd_stream),
      .rd_addr  (st_rd_addr)
  );

  typedef struct {
    int tag;
    int lcode;
    int fdm_log2;
    int log2n;
    int smask;
    int first_bins[8];
    int half;
    int double_half;
  } occasion_t;

  // store halves as admission assigns them
  int next_half = 0;

  occasion_t occasions[$];
  occasion_t by_tag[16];

  function automatic void add_occasion(input int tag, input int lcode, input int fdm_log2,
                                       input int log2n, input int smask, input int first_bin,
                                       input int spacing);
    occasion_t o;
    logic [CXW-1:0] h;
    o.tag = tag;
    o.lcode = lcode;
    o.fdm_log2 = fdm_log2;
    o.log2n = log2n;
    o.smask = smask;
    for (int f = 0; f < 8; f++) o.first_bins[f] = first_bin + f * spacing;
    void'(corr_ref_setup(tag, 77 + tag, lcode, fdm_log2, log2n, smask, 1, o.first_bins[0],
                         o.first_bins[1], o.first_bins[2], o.first_bins[3], o.first_bins[4],
                         o.first_bins[5], o.first_bins[6], o.first_bins[7]));
    void'(corr_ref_compute(tag));
    h = '0;
    o.double_half = (((seq_len(lcode) + 3) / 4 + 1) << fdm_log2) > 844;
    o.half = o.double_half ? 0 : next_half;
    next_half = o.double_half ? 0 : 1 - next_half;
    h[`IPR_CX_HALF] = o.half;
    h[`IPR_CX_DOUBLE] = o.double_half;
    h[`IPR_CX_LCODE] = lcode;
    h[`IPR_CX_FDM_LOG2] = fdm_log2;
    h[`IPR_CX_SMASK] = smask;
    h[`IPR_CX_FFT_LOG2] = log2n;
    h[`IPR_CX_BIN0] = o.first_bins[0];
    h[`IPR_CX_BIN1] = o.first_bins[1];
    h[`IPR_CX_BIN2] = o.first_bins[2];
    h[`IPR_CX_BIN3] = o.first_bins[3];
    h[`IPR_CX_BIN4] = o.first_bins[4];
    h[`IPR_CX_BIN5] = o.first_bins[5];
    h[`IPR_CX_BIN6] = o.first_bins[6];
    h[`IPR_CX_BIN7] = o.first_bins[7];
    header[tag] = h;
    by_tag[tag] = o;
    occasions.push_back(o);
  endfunction

  function automatic int region_words(input occasion_t o);
    return ((seq_len(o.lcode) + 3) / 4 + 1) * (1 << o.fdm_log2);
  endfunction

  // inputs change on the falling edge with blocking assignments. verilator commits the
  // nonblocking writes of a waiting task once per statement in source order, which keeps
  // only the last lane of a loop and lets the closing fout_valid <= 0 hide the next stream.
  task automatic drive_occasion(input occasion_t o);
    int n;
    int kq;
    bit [1:0] needed;
    n = 1 << o.log2n;
    forever begin
      needed = o.double_half ? 2'b11 : (2'b01 << o.half);
      if ((dut.u_corr_extract_chk.busy & needed) == 2'b00) break;
      @(negedge clk);
    end
    for (int s = 0; s < 8; s++) begin
      if (!o.smask[s]) continue;
      repeat ($urandom_range(6)) @(negedge clk);
      for (int t = 0; t < n / 4; t++) begin
        kq = bitrev(t, o.log2n - 2);
        fout_valid  = 1'b1;
        fout_first  = (t == 0);
        fout_last   = (t == n / 4 - 1);
        fout_tag    = o.tag;
        fout_stream = s;
        fout_log2n  = o.log2n;
        fout_exp    = corr_ref_fout_exp(o.tag, s);
        for (int q = 0; q < 4; q++) begin
          int bin;
          bin = q * n / 4 + kq;
          fout_bin[q*13+:13] = bin;
          fout_data[2*q*18+:18] = corr_ref_fout_i(o.tag, s, bin);
          fout_data[(2*q+1)*18+:18] = corr_ref_fout_q(o.tag, s, bin);
        end
        @(negedge clk);
      end
      fout_valid = 1'b0;
    end
  endtask

  // announced spectra wait here to be read back
  typedef struct {
    int tag;
    int stream;
    bit half;
    bit double_half;
    bit last;
  } spectrum_t;

  spectrum_t announced[$];
  int streams_checked;

  always @(posedge clk) begin
    if (rst_n && sx_valid) begin
      spectrum_t a;
      occasion_t o;
      o = by_tag[sx_tag];
      for (int f = 0; f < (1 << o.fdm_log2); f++) begin
        check(sx_shift[f*5+:5] == corr_ref_shift(sx_tag, f, sx_stream),
              $sformatf("tag %0d stream %0d occasion %0d: shift %0d, expected %0d", sx_tag,
                        sx_stream, f, sx_shift[f*5+:5], corr_ref_shift(sx_tag, f, sx_stream)));
      end
      check($signed(sx_exp) == corr_ref_fout_exp(sx_tag, sx_stream), "stream exponent");
      check(sx_double == (region_words(o) > 844), "double-half occasion");
      check(sx_double || sx_half == o.half, "store half of the occasion");
      a.tag = sx_tag;
      a.stream = sx_stream;
      a.half = sx_half;
      a.double_half = sx_double;
      a.last = (sx_stream == $clog2(o.smask + 1) - 1);
      announced.push_back(a);
    end
  end

  // read every element back at the place the bank map gives it
  task automatic read_back(input spectrum_t a);
    occasion_t o;
    int n, words, fdm;
    o = by_tag[a.tag];
    n = 1 << o.log2n;
    words = (seq_len(o.lcode) + 3) / 4 + 1;
    fdm = 1 << o.fdm_log2;
    for (int f = 0; f < fdm; f++) begin
      for (int e = 0; e < seq_len(o.lcode); e++) begin
        int bin, quarter, sub, group, f_local;
        bit half;
        bin = (o.first_bins[f] + e) & (n - 1);
        quarter = bin >> (o.log2n - 2);
        sub = (bin + quarter) & 3;
        group = ((o.first_bins[f] & 3) + e) >> 2;
        half = a.double_half ? (f >= fdm / 2) : a.half;
        f_local = a.double_half ? f % (fdm / 2) : f;
        st_rd_en     = 1'b1;
        st_rd_half   = half;
        st_rd_stream = a.stream;
        st_rd_addr   = f_local * words + group;
        @(negedge clk);
        st_rd_en = 1'b0;
        repeat (STORE_LAT - 1) @(negedge clk);
        if (st_rd_data[sub*36+:18] !== 18'(corr_ref_fout_i(a.tag, a.stream, bin)) ||
            st_rd_data[sub*36+18+:18] !== 18'(corr_ref_fout_q(a.tag, a.stream, bin))) begin
          check(0, $sformatf("tag %0d stream %0d occasion %0d element %0d: wrong word", a.tag,
                             a.stream, f, e));
        end else begin
          check(1, "element");
        end
      end
    end
    streams_checked++;
    if (a.last) begin
      rel_valid  = 1'b1;
      rel_half   = a.half;
      rel_double = a.double_half;
      @(negedge clk);
      rel_valid = 1'b0;
    end
  endtask

  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && announced.size() != 0) read_back(announced.pop_front());
    end
  end

  longint cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $error("watchdog: %0d streams checked", streams_checked);
      $display("TEST FAILED");
      $finish;
    end
  end

  initial begin
    int total;
    streams_checked = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // an occasion cut by a reset must leave nothing behind
    checking = 1'b0;
    add_occasion(1, 2, 2, 13, 8'b0000_0011, -2000, 900);
    fork
      drive_occasion(occasions[0]);
      repeat (1500) @(negedge clk);
    join_any
    disable fork;
    rst_n = 1'b0;
    next_half = 0;
    fout_valid = 1'b0;
    repeat (3) @(negedge clk);
    announced.delete();
    rst_n = 1'b1;
    occasions.delete();
    @(negedge clk);
    checking = 1'b1;

    // sizes, FDM 1 to 8, masks and both double-half cases
    add_occasion(2, 0, 3, 11, 8'b1010_0101, -620, 150);
    add_occasion(3, 2, 3, 13, 8'b0000_0110, -3400, 845);
    add_occasion(4, 3, 1, 12, 8'b1000_0000, -1303, 1301);
    add_occasion(5, 3, 2, 13, 8'b0001_0001, -2901, 1402);
    add_occasion(6, 1, 2, 12, 8'b0100_0000, -1502, 701);
    add_occasion(7, 0, 0, 11, 8'b0000_1000, -1024, 0);
    add_occasion(8, 2, 1, 11, 8'b0000_0001, -1023, 1100);
    total = 0;
    foreach (occasions[i]) total += $countones(occasions[i].smask);
    foreach (occasions[i]) drive_occasion(occasions[i]);
    wait (streams_checked == total);
    repeat (20) @(negedge clk);
    $display("%0d checks, %0d errors, %0d streams", checks, errors, streams_checked);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
