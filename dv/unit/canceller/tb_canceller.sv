`include "ipr_defs.vh"

module canceller_bench;

  import "DPI-C" function void canc_ref_slot(
    input int f,
    input int j,
    input int hit,
    input int root,
    input int pos
  );
  import "DPI-C" function int canc_ref_root(
    input int length,
    input int u,
    input int k,
    input int q
  );
  import "DPI-C" function void canc_ref_make(
    input int f,
    input int s,
    input int length,
    input int log2m,
    input int k,
    input int kind,
    input int seed
  );
  import "DPI-C" function int canc_ref_in(
    input int f,
    input int s,
    input int n,
    input int q
  );
  import "DPI-C" function int canc_ref_out(
    input int f,
    input int s,
    input int n,
    input int q
  );
  import "DPI-C" function int canc_ref_shift(
    input int f,
    input int s
  );
  import "DPI-C" function int canc_ref_changed(
    input int f,
    input int s,
    input int length
  );
  import "DPI-C" function int canc_ref_clipped(
    input int f,
    input int s,
    input int length
  );

  localparam int TW = `IPR_TAG_W;
  localparam int HXW = `IPR_HX_W;
  localparam int AW = `IPR_SPEC_ADDR_W;
  localparam int DW = 2 * `IPR_FFT_OUT_W;
  localparam int RW = `IPR_ROOT_W;
  localparam int DEPTH = 844;
  localparam int T_XG = 40;
  localparam int T_XE = 64;

  localparam int KIND_STRONG = 0;
  localparam int KIND_NOISE = 1;
  localparam int KIND_FULL = 2;
  localparam int KIND_WEAK = 3;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  // context header
  wire [               TW-1:0] cx_rd_tag;
  reg  [              HXW-1:0] cx_rd_hdr;
  reg  [              HXW-1:0] header        [16];

  // first search done
  reg                          cf_valid = 1'b0;
  reg  [               TW-1:0] cf_tag = '0;

  // selection slots
  reg                          sel_valid = 1'b0;
  wire                         sel_ready;
  reg  [               TW-1:0] sel_tag = '0;
  reg  [      `IPR_FO_W-1:0]   sel_fo = '0;
  reg  [`IPR_SEL_SLOT_W-1:0]   sel_slot = '0;
  reg                          sel_hit = 1'b0;
  reg  [`IPR_ROOT_SLOT_W-1:0]  sel_root = '0;
  reg  [ `IPR_POS256_W-1:0]    sel_pos = '0;
  reg                          sel_last = 1'b0;

  // root generator
  wire                         rg_req_valid;
  reg                          rg_req_ready = 1'b0;
  wire [               TW-1:0] rg_req_tag;
  wire [`IPR_ROOT_SLOT_W-1:0]  rg_req_root;
  wire [  `IPR_LCODE_W-1:0]    rg_req_lcode;
  reg                          rg_valid = 1'b0;
  wire                         rg_ready;
  reg  [           8*RW-1:0]   rg_data = '0;
  reg                          rg_last = 1'b0;

  // spectrum store
  wire                         st_rd_en;
  wire                         st_rd_half;
  wire [ `IPR_STREAM_W-1:0]    st_rd_stream;
  wire [               AW-1:0] st_rd_addr;
  reg  [             4*DW-1:0] st_rd_data;
  wire [                  3:0] st_wr_en;
  wire                         st_wr_half;
  wire [ `IPR_STREAM_W-1:0]    st_wr_stream;
  wire [             4*AW-1:0] st_wr_addr;
  wire [             4*DW-1:0] st_wr_data;

  // results
  wire                         sh_valid;
  wire [               TW-1:0] sh_tag;
  wire [      `IPR_FO_W-1:0]   sh_fo;
  wire [ `IPR_STREAM_W-1:0]    sh_stream;
  wire [  `IPR_SHIFT_W-1:0]    sh_value;
  wire                         done_valid;
  wire [               TW-1:0] done_tag;

  ipr_canceller dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cx_rd_tag   (cx_rd_tag),
      .cx_rd_hdr   (cx_rd_hdr),
      .cf_valid    (cf_valid),
      .cf_tag      (cf_tag),
      .sel_valid   (sel_valid),
      .sel_ready   (sel_ready),
      .sel_tag     (sel_tag),
      .sel_fo      (sel_fo),
      .sel_slot    (sel_slot),
      .sel_hit     (sel_hit),
      .sel_root    (sel_root),
      .sel_pos     (sel_pos),
      .sel_last    (sel_last),
      .rg_req_valid(rg_req_valid),
      .rg_req_ready(rg_req_ready),
      .rg_req_tag  (rg_req_tag),
      .rg_req_root (rg_req_root),
      .rg_req_lcode(rg_req_lcode),
      .rg_valid    (rg_valid),
      .rg_ready    (rg_ready),
      .rg_data     (rg_data),
      .rg_last     (rg_last),
      .st_rd_en    (st_rd_en),
      .st_rd_half  (st_rd_half),
      .st_rd_stream(st_rd_stream),
      .st_rd_addr  (st_rd_addr),
      .st_rd_data  (st_rd_data),
      .st_wr_en    (st_wr_en),
      .st_wr_half  (st_wr_half),
      .st_wr_stream(st_wr_stream),
      .st_wr_addr  (st_wr_addr),
      .st_wr_data  (st_wr_data),
      .sh_valid    (sh_valid),
      .sh_tag      (sh_tag),
      .sh_fo       (sh_fo),
      .sh_stream   (sh_stream),
      .sh_value    (sh_value),
      .done_valid  (done_valid),
      .done_tag    (done_tag)
  );

  // checks

  int errors = 0;
  int checks = 0;
  int reported = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (reported < 200) $error("%s", what);
      reported++;
    end
  endfunction

  function automatic int seq_len(input int lcode);
    case (lcode)
      0: return 139;
      1: return 571;
      2: return 839;
      default: return 1151;
    endcase
  endfunction

  function automatic int ifft_log2(input int lcode);
    case (lcode)
      0: return 8;
      3: return 11;
      default: return 10;
    endcase
  endfunction

  function automatic int bit_length(input int value);
    int n = 0;
    while ((1 << n) <= value) n++;
    return n;
  endfunction

  // random streams of the bench, reseeded for each run of a descriptor
  function automatic int unsigned next_random(inout int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  int unsigned desc_state = 1;
  int unsigned drive_state = 1;
  int unsigned root_state = 1;

  function automatic int pick(input int lo, input int hi);
    return lo + int'(next_random(desc_state) % (hi - lo + 1));
  endfunction

  function automatic int drive_pick(input int lo, input int hi);
    return lo + int'(next_random(drive_state) % (hi - lo + 1));
  endfunction

  longint cycles = 0;
  always @(posedge clk) cycles <= cycles + 1;

  always @(posedge clk) cx_rd_hdr <= header[cx_rd_tag];

  // occasion under test

  int occ_tag;
  int occ_lcode;
  int occ_length;
  int occ_log2m;
  int occ_log2n;
  int occ_fdm_log2;
  int occ_fo;
  int occ_smask;
  int occ_streams;
  int occ_k;
  int occ_words;
  bit occ_half;
  bit occ_double;
  int occ_bin[8];
  int slot_hit[8][4];
  int slot_root[8][4];
  int slot_pos[8][4];
  int root_u[16][64];

  // bench options
  int rg_stall = 0;
  int sel_stall = 0;

  // store model

  logic [DW-1:0] mem[2][8][4][DEPTH];
  logic [DW-1:0] want[2][8][4][DEPTH];
  bit element[2][8][4][DEPTH];

  logic [4*DW-1:0] rd_pipe[4];
  bit rd_pipe_valid[4];

  function automatic int elem_half(input int f);
    return occ_double ? int'(f >= occ_fo / 2) : int'(occ_half);
  endfunction

  function automatic int elem_word(input int f, input int n);
    int f_local = occ_double ? f % (occ_fo / 2) : f;
    return f_local * occ_words + (((occ_bin[f] & 3) + n) >> 2);
  endfunction

  function automatic int elem_sub(input int f, input int n);
    int b = (occ_bin[f] + n) & ((1 << occ_log2n) - 1);
    return (b + (b >> (occ_log2n - 2))) & 3;
  endfunction

  // frequency occasion of a store word, or -1 outside the occasion's words
  function automatic int word_fo(input int half, input int stream, input int addr);
    int f_local;
    if (!((occ_smask >> stream) & 1)) return -1;
    if (!occ_double && half != int'(occ_half)) return -1;
    f_local = addr / occ_words;
    if (occ_double) begin
      if (f_local >= occ_fo / 2) return -1;
      return f_local + half * occ_fo / 2;
    end
    if (f_local >= occ_fo) return -1;
    return f_local;
  endfunction

  // phase of the occasion and its events
  bit active = 1'b0;
  bit cf_seen = 1'b0;
  bit done_seen = 1'b0;
  longint cf_cycle;
  longint last_sel_cycle;
  longint done_cycle;
  longint last_write_cycle;
  longint first_access_cycle;
  int sel_taken = 0;
  int done_count = 0;
  int shifts_seen = 0;
  int sh_got[8][8];
  int reads = 0;
  int writes = 0;
  int occ_writes = 0;

  longint last_sh_cycle;

  task automatic watch_events();
    if (cf_valid) begin
      cf_seen  = 1'b1;
      cf_cycle = cycles;
    end
    if (sel_valid && sel_ready) begin
      sel_taken++;
      if (sel_last) last_sel_cycle = cycles;
    end
    if (rg_req_valid && rg_req_ready || st_rd_en || st_wr_en != 4'd0)
      if (first_access_cycle < 0) first_access_cycle = cycles;
  endtask

  task automatic watch_store();
    logic [4*DW-1:0] word;
    int addr;
    int f;
    if (st_rd_en) begin
      reads++;
      check(st_rd_addr < DEPTH, $sformatf("read of word %0d", st_rd_addr));
      check(active && cf_seen && !done_seen, $sformatf(
            "store read at clock %0d outside the occasion's cancellation", cycles));
      for (int c = 0; c < 4; c++) begin
        check(!(st_wr_en[c] && st_wr_half == st_rd_half && st_wr_stream == st_rd_stream),
              $sformatf("sub-bank %0d of half %0d stream %0d read and written in clock %0d", c,
                        st_rd_half, st_rd_stream, cycles));
        word[c*DW+:DW] = st_rd_addr < DEPTH ? mem[st_rd_half][st_rd_stream][c][st_rd_addr] : 'x;
      end
    end
    for (int c = 0; c < 4; c++) begin
      if (st_wr_en[c]) begin
        addr = int'(st_wr_addr[c*AW+:AW]);
        f = word_fo(int'(st_wr_half), int'(st_wr_stream), addr);
        writes++;
        occ_writes++;
        check(active && cf_seen && !done_seen, $sformatf(
              "store write at clock %0d outside the occasion's cancellation", cycles));
        check(addr < DEPTH && f >= 0, $sformatf(
              "write outside the occasion: half %0d stream %0d sub-bank %0d word %0d", st_wr_half,
              st_wr_stream, c, addr));
        if (addr < DEPTH) mem[st_wr_half][st_wr_stream][c][addr] = st_wr_data[c*DW+:DW];
        if (f >= 0)
          check(sh_got[f][st_wr_stream] == 0, $sformatf(
                "write to occasion %0d stream %0d after its shift", f, st_wr_stream));
        last_write_cycle = cycles;
      end
    end

    // data on the port five clocks after the read, held until the next
    if (rd_pipe_valid[3]) st_rd_data <= rd_pipe[3];
    for (int i = 3; i > 0; i--) begin
      rd_pipe[i] = rd_pipe[i-1];
      rd_pipe_valid[i] = rd_pipe_valid[i-1];
    end
    rd_pipe[0] = word;
    rd_pipe_valid[0] = st_rd_en;
  endtask

  task automatic watch_results();
    int f;
    int s;
    if (sh_valid) begin
      f = int'(sh_fo);
      s = int'(sh_stream);
      shifts_seen++;
      last_sh_cycle = cycles;
      check(active && cf_seen && !done_seen, $sformatf("shift at clock %0d outside the occasion",
                                                       cycles));
      check(int'(sh_tag) == occ_tag, $sformatf("shift with tag %0d, expected %0d", sh_tag,
                                               occ_tag));
      if (f < occ_fo && ((occ_smask >> s) & 1)) begin
        check(sh_got[f][s] == 0, $sformatf("second shift of occasion %0d stream %0d", f, s));
        sh_got[f][s]++;
        check(int'(sh_value) == canc_ref_shift(f, s), $sformatf(
              "tag %0d occasion %0d stream %0d: shift %0d, expected %0d", occ_tag, f, s,
              sh_value, canc_ref_shift(f, s)));
      end else begin
        check(0, $sformatf("shift of occasion %0d stream %0d, not in the occasion", f, s));
      end
    end
    if (done_valid) begin
      done_count++;
      check(active && cf_seen && !done_seen, $sformatf("done at clock %0d outside the occasion",
                                                       cycles));
      check(int'(done_tag) == occ_tag, $sformatf("done with tag %0d, expected %0d", done_tag,
                                                 occ_tag));
      check(cycles > last_write_cycle, $sformatf("done at clock %0d, last write at %0d", cycles,
                                                 last_write_cycle));
      check(cycles > last_sh_cycle && shifts_seen == occ_fo * occ_streams, $sformatf(
            "done at clock %0d after %0d shifts of %0d, the last at %0d", cycles, shifts_seen,
            occ_fo * occ_streams, last_sh_cycle));
      done_seen  = 1'b1;
      done_cycle = cycles;
    end
  endtask

  // root generator: inversion of 19 + 5 n_L clocks, four pipeline stages
  // after the issue, all held while a beat waits

  bit inv_busy = 1'b0;
  longint inv_ready_at;
  int inv_tag;
  int inv_root;
  int inv_lcode;
  bit seq_active = 1'b0;
  int seq_length;
  int seq_u;
  int seq_beat;
  int seq_beats;
  logic [8*RW-1:0] rg_pipe[4];
  bit rg_pipe_valid[4];
  bit rg_pipe_last[4];
  int root_asked[64];

  task automatic root_generator();
    bit stall_issue;
    bit stall_req;
    bit hold;
    bit issue;
    bit issue_last;
    logic [8*RW-1:0] beat;
    stall_issue = next_random(root_state) % 100 < rg_stall;
    stall_req = next_random(root_state) % 100 < rg_stall;
    if (!rst_n) begin
      inv_busy = 1'b0;
      seq_active = 1'b0;
      foreach (rg_pipe_valid[i]) rg_pipe_valid[i] = 1'b0;
      rg_valid <= 1'b0;
      rg_req_ready <= 1'b0;
    end else begin
      if (rg_req_valid && rg_req_ready) begin
        root_asked[rg_req_root]++;
        check(active && cf_seen && !done_seen, $sformatf(
              "root request at clock %0d outside the occasion's cancellation", cycles));
        check(int'(rg_req_tag) == occ_tag && int'(rg_req_lcode) == occ_lcode, $sformatf(
              "root request tag %0d length code %0d, expected %0d and %0d", rg_req_tag,
              rg_req_lcode, occ_tag, occ_lcode));
        inv_busy = 1'b1;
        inv_ready_at = cycles + 19 + 5 * bit_length(seq_len(int'(rg_req_lcode)));
        inv_tag = int'(rg_req_tag);
        inv_root = int'(rg_req_root);
        inv_lcode = int'(rg_req_lcode);
      end
      hold = rg_valid && !rg_ready;
      issue = 1'b0;
      issue_last = 1'b0;
      if (!hold && seq_active && !stall_issue) begin
        issue = 1'b1;
        for (int j = 0; j < 4; j++) begin
          beat[32*j+:16] = 16'(canc_ref_root(seq_length, seq_u, 4 * seq_beat + j, 0));
          beat[32*j+16+:16] = 16'(canc_ref_root(seq_length, seq_u, 4 * seq_beat + j, 1));
        end
        issue_last = seq_beat == seq_beats - 1;
        seq_beat++;
        if (issue_last) seq_active = 1'b0;
      end
      if (!seq_active && inv_busy && cycles >= inv_ready_at) begin
        seq_active = 1'b1;
        seq_length = seq_len(inv_lcode);
        seq_u = root_u[inv_tag][inv_root];
        seq_beat = 0;
        seq_beats = (seq_length + 3) / 4;
        inv_busy = 1'b0;
      end
      if (!hold) begin
        rg_valid <= rg_pipe_valid[3];
        rg_data  <= rg_pipe[3];
        rg_last  <= rg_pipe_last[3];
        for (int i = 3; i > 0; i--) begin
          rg_pipe[i] = rg_pipe[i-1];
          rg_pipe_valid[i] = rg_pipe_valid[i-1];
          rg_pipe_last[i] = rg_pipe_last[i-1];
        end
        rg_pipe[0] = beat;
        rg_pipe_valid[0] = issue;
        rg_pipe_last[0] = issue_last;
      end
      rg_req_ready <= !inv_busy && !stall_req;
    end
  endtask

  // one block, so that the events of a clock are seen in a fixed order
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (rd_pipe_valid[i]) rd_pipe_valid[i] = 1'b0;
    end else begin
      watch_events();
      watch_store();
    end
    root_generator();
    if (rst_n) watch_results();
  end

  // descriptor of one occasion

  task automatic make_header();
    logic [HXW-1:0] h;
    h = '0;
    for (int f = 0; f < 8; f++) h[`IPR_BIN_W*f+:`IPR_BIN_W] = `IPR_BIN_W'(occ_bin[f]);
    h[`IPR_HX_FDM_LOG2] = occ_fdm_log2[1:0];
    h[`IPR_HX_LCODE] = occ_lcode[1:0];
    h[`IPR_HX_IFFT_LOG2] = occ_log2m[3:0];
    h[`IPR_HX_SMASK] = occ_smask[7:0];
    h[`IPR_HX_K] = occ_k[2:0];
    h[`IPR_HX_HALF] = occ_half;
    h[`IPR_HX_DOUBLE] = occ_double;
    h[`IPR_HX_FFT_LOG2] = occ_log2n[3:0];
    header[occ_tag] = h;
  endtask

  // sizes, bins and roots; slots are chosen apart
  task automatic set_descriptor(input int tag, input int lcode, input int log2n, input int fdm_log2,
                                input int smask, input int k, input bit half);
    int n = 1 << log2n;
    occ_tag = tag;
    occ_lcode = lcode;
    occ_length = seq_len(lcode);
    occ_log2m = ifft_log2(lcode);
    occ_log2n = log2n;
    occ_fdm_log2 = fdm_log2;
    occ_fo = 1 << fdm_log2;
    occ_smask = smask;
    occ_streams = $countones(smask);
    occ_k = k;
    occ_words = (occ_length + 3) / 4 + 1;
    occ_double = occ_fo * occ_words > DEPTH;
    occ_half = occ_double ? 1'b0 : half;
    for (int f = 0; f < 8; f++) begin
      int b;
      case (pick(0, 5))
        0: b = -n / 2;
        1: b = n / 2 - occ_length;
        2: b = -occ_length / 2;
        default: b = pick(-n / 2, n / 2 - occ_length);
      endcase
      occ_bin[f] = f < occ_fo ? b : pick(-4096, 4095);
    end
    for (int r = 0; r < 64; r++) root_u[tag][r] = pick(1, occ_length - 1);
    make_header();
  endtask

  // position mode: 0 anywhere, 1 near zero, 2 near 256 M
  function automatic int pick_pos(input int mode);
    int top = 256 << occ_log2m;
    case (mode)
      1: return pick(0, 3) == 0 ? 0 : pick(0, 300);
      2: return pick(0, 3) == 0 ? top - 1 : pick(top - 300, top - 1);
      default: return pick(0, top - 1);
    endcase
  endfunction

  // empty: percent of empty slots; same_root: percent of slots that reuse
  // the previous slot's root
  task automatic set_slots(input int empty, input int same_root, input int pos_mode);
    for (int f = 0; f < 8; f++) begin
      for (int j = 0; j < 4; j++) begin
        slot_hit[f][j] = pick(0, 99) >= empty;
        slot_root[f][j] = (j > 0 && pick(0, 99) < same_root) ? slot_root[f][j-1] : pick(0, 63);
        slot_pos[f][j] = pos_mode == 3 ? pick_pos(pick(0, 2)) : pick_pos(pos_mode);
        if (j > 0 && slot_root[f][j] == slot_root[f][j-1] && pick(0, 3) == 0)
          slot_pos[f][j] = slot_pos[f][j-1];
        canc_ref_slot(f, j, slot_hit[f][j], root_u[occ_tag][slot_root[f][j]], slot_pos[f][j]);
      end
    end
  endtask

  // store contents: random words everywhere, the spectra at their places
  task automatic fill_store(input int kind, input int seed);
    for (int h = 0; h < 2; h++)
      for (int s = 0; s < 8; s++)
        for (int c = 0; c < 4; c++)
          for (int a = 0; a < DEPTH; a++) begin
            mem[h][s][c][a] = {$urandom, $urandom};
            want[h][s][c][a] = mem[h][s][c][a];
            element[h][s][c][a] = 1'b0;
          end
    for (int f = 0; f < occ_fo; f++) begin
      for (int s = 0; s < 8; s++) begin
        if (!((occ_smask >> s) & 1)) continue;
        canc_ref_make(f, s, occ_length, occ_log2m, occ_k, kind, seed);
        for (int n = 0; n < occ_length; n++) begin
          int h = elem_half(f);
          int c = elem_sub(f, n);
          int a = elem_word(f, n);
          mem[h][s][c][a] = {18'(canc_ref_in(f, s, n, 1)), 18'(canc_ref_in(f, s, n, 0))};
          want[h][s][c][a] = {18'(canc_ref_out(f, s, n, 1)), 18'(canc_ref_out(f, s, n, 0))};
          element[h][s][c][a] = 1'b1;
        end
      end
    end
  endtask

  // every word against the reference residual or its old value
  int words_checked = 0;
  int elements_changed = 0;
  int elements_clipped = 0;

  task automatic compare_store();
    int bad = 0;
    for (int h = 0; h < 2; h++)
      for (int s = 0; s < 8; s++)
        for (int c = 0; c < 4; c++)
          for (int a = 0; a < DEPTH; a++) begin
            words_checked++;
            if (mem[h][s][c][a] !== want[h][s][c][a]) begin
              bad++;
              if (bad <= 8)
                $display("tag %0d half %0d stream %0d sub-bank %0d word %0d (%s): %h, expected %h",
                         occ_tag, h, s, c, a, element[h][s][c][a] ? "element" : "not an element",
                         mem[h][s][c][a], want[h][s][c][a]);
            end
          end
    check(bad == 0, $sformatf("tag %0d: %0d store words differ from the reference", occ_tag, bad));
    for (int f = 0; f < occ_fo; f++)
      for (int s = 0; s < 8; s++)
        if ((occ_smask >> s) & 1) begin
          elements_changed += canc_ref_changed(f, s, occ_length);
          elements_clipped += canc_ref_clipped(f, s, occ_length);
        end
  endtask

  // driving one occasion

  task automatic send_cf();
    cf_valid = 1'b1;
    cf_tag   = TW'(occ_tag);
    @(negedge clk);
    cf_valid = 1'b0;
  endtask

  task automatic send_slots();
    int count = 0;
    for (int f = 0; f < occ_fo; f++) begin
      for (int j = 0; j < occ_k; j++) begin
        while (sel_stall > 0 && drive_pick(0, 99) < sel_stall) begin
          sel_valid = 1'b0;
          @(negedge clk);
        end
        sel_valid = 1'b1;
        sel_tag = TW'(occ_tag);
        sel_fo = `IPR_FO_W'(f);
        sel_slot = `IPR_SEL_SLOT_W'(j);
        sel_hit = slot_hit[f][j] != 0;
        sel_root = `IPR_ROOT_SLOT_W'(slot_root[f][j]);
        sel_pos = `IPR_POS256_W'(slot_pos[f][j]);
        sel_last = f == occ_fo - 1 && j == occ_k - 1;
        count++;
        do @(negedge clk); while (sel_taken < count);
      end
    end
    sel_valid = 1'b0;
    sel_last  = 1'b0;
  endtask

  // mode 0: cf before the slots, 1: after them, 2: anywhere, 3: in the
  // clock that offers the last slot
  task automatic drive_occasion(input int mode);
    int slot_delay = 0;
    int cf_delay = 0;
    sel_taken = 0;
    case (mode)
      0: slot_delay = 1 + drive_pick(0, 20);
      1: cf_delay = drive_pick(0, 20);
      2: cf_delay = drive_pick(0, occ_fo * occ_k * 2 + 4);
      default: ;
    endcase
    fork
      begin
        repeat (slot_delay) @(negedge clk);
        send_slots();
      end
      begin
        // the count moves on the rising edge, so the pulse starts at the next falling one
        if (mode == 1) begin
          wait (sel_taken == occ_fo * occ_k);
          @(negedge clk);
        end
        if (mode == 3) wait (sel_valid && sel_last);
        repeat (cf_delay) @(negedge clk);
        send_cf();
      end
    join
  endtask

  function automatic longint t_x();
    int n_l = bit_length(occ_length);
    int g_l = (occ_length + 3) / 4;
    int w_s = occ_words;
    int g_max;
    if (20 + 5 * n_l > g_l) g_l = 20 + 5 * n_l;
    g_max = g_l > w_s ? g_l : w_s;
    return longint'(24 + 5 * n_l)
        + longint'(occ_fo) * (g_max + (occ_streams - 1) * w_s + T_XG)
        + longint'(occ_fo) * occ_k * (g_max + ((occ_streams > 2 ? occ_streams : 2) - 1) * w_s + T_XG)
        + w_s + T_XE;
  endfunction

  longint worst_margin = -1;
  string worst_case = "";
  int occasions_run = 0;

  task automatic clear_occasion();
    active = 1'b1;
    cf_seen = 1'b0;
    done_seen = 1'b0;
    done_count = 0;
    shifts_seen = 0;
    last_write_cycle = -1;
    occ_writes = 0;
    last_sh_cycle = -1;
    last_sel_cycle = -1;
    first_access_cycle = -1;
    foreach (sh_got[f, s]) sh_got[f][s] = 0;
    foreach (root_asked[r]) root_asked[r] = 0;
  endtask

  // one sequence for each frequency occasion and slot, root slot 0 for an empty slot
  task automatic check_root_requests();
    int expected[64];
    foreach (expected[r]) expected[r] = 0;
    for (int f = 0; f < occ_fo; f++)
      for (int j = 0; j < occ_k; j++) expected[slot_hit[f][j] ? slot_root[f][j] : 0]++;
    foreach (expected[r])
      check(root_asked[r] == expected[r], $sformatf(
            "tag %0d: %0d requests of root slot %0d, expected %0d", occ_tag, root_asked[r], r,
            expected[r]));
  endtask

  // a plan entry: one descriptor, run once or twice
  typedef struct {
    int tag;
    int lcode;
    int log2n;
    int fdm_log2;
    int smask;
    int k;
    int half;
    int desc_seed;
    int seed;
    int empty;
    int same_root;
    int pos_mode;
    int kind;
    int pair;
    int abort_writes;
    int order;
    int settle;
    int stall_free_start;
  } entry_t;

  entry_t plan[$];

  // one run of the current descriptor; returns the clocks from the later of
  // cf and the last slot to done. With abort_writes above zero the run is cut
  // by a reset after that many writes, and rst_n is left low for the next run.
  task automatic run_occasion(input entry_t e, input int kind, input int empty,
                              input int slot_seed, input int abort_writes, output longint span);
    longint start;
    longint limit;
    longint trigger;
    int mode;
    int saved_stall;
    desc_state = 32'(slot_seed) * 32'h9e3779b1 + 1;
    set_slots(empty, e.same_root, e.pos_mode);
    fill_store(kind, e.seed);
    drive_state = 32'(e.seed) ^ 32'h5bd1e995;
    root_state = 32'(e.seed) ^ 32'h27d4eb2f;
    mode = e.order >= 0 ? e.order : drive_pick(0, 3);
    clear_occasion();
    limit = 4 * t_x() + 20000;
    start = cycles;
    saved_stall = sel_stall;
    if (e.stall_free_start) sel_stall = 0;

    // cf or the first slot in the first clock after a reset
    rst_n = 1'b1;
    fork
      drive_occasion(mode);
    join_none
    while (!(cf_seen && last_sel_cycle >= 0) && cycles < start + limit) @(negedge clk);
    trigger = cf_cycle > last_sel_cycle ? cf_cycle : last_sel_cycle;
    if (abort_writes > 0) begin
      while (!(occ_writes >= abort_writes) && !done_seen && cycles < trigger + limit)
        @(negedge clk);
      repeat (drive_pick(0, 50)) @(negedge clk);
      disable fork;
      check(occ_writes > 0 && !done_seen, $sformatf(
            "tag %0d: no write, or done, before the reset", occ_tag));
      active = 1'b0;
      rst_n = 1'b0;
      cf_valid = 1'b0;
      sel_valid = 1'b0;
      repeat (drive_pick(1, 4)) @(negedge clk);
      sel_stall = saved_stall;
      span = 0;
      return;
    end
    wait fork;
    sel_stall = saved_stall;
    while (!done_seen && cycles < trigger + limit) @(negedge clk);
    if (!done_seen) begin
      check(0, $sformatf("tag %0d: no done within %0d clocks of the trigger", occ_tag, limit));
      finish_test();
    end
    repeat (e.settle) @(negedge clk);
    active = 1'b0;
    check(done_count == 1, $sformatf("tag %0d: %0d done pulses", occ_tag, done_count));
    check(first_access_cycle < 0 || first_access_cycle > cf_cycle, $sformatf(
          "tag %0d: first access at clock %0d, cf at %0d", occ_tag, first_access_cycle, cf_cycle));
    foreach (sh_got[f, s])
      if (f < occ_fo && ((occ_smask >> s) & 1))
        check(sh_got[f][s] == 1, $sformatf("tag %0d occasion %0d stream %0d: %0d shifts", occ_tag,
                                           f, s, sh_got[f][s]));
    check_root_requests();
    compare_store();
    span = done_cycle - trigger;
    occasions_run++;
  endtask

  // a pair runs the descriptor with preambles, then with noise and other
  // slots under the same handshakes: the two times must agree, and
  // stay within T_X when nothing stalls
  task automatic run_plan();
    foreach (plan[i]) begin
      entry_t e = plan[i];
      longint span[2];
      string what;
      int errors_before = errors;
      int runs = e.pair ? 2 : 1;
      desc_state = e.desc_seed;
      set_descriptor(e.tag, e.lcode, e.log2n, e.fdm_log2, e.smask, e.k, 1'(e.half));
      for (int r = 0; r < runs; r++) begin
        if (r > 0) @(negedge clk);
        desc_state = 32'(e.seed) * 32'h9e3779b1 + 7;
        run_occasion(e, r == 0 ? e.kind : KIND_NOISE, r == 0 ? e.empty : pick(0, 100),
                     e.seed + 7919 * r, r == 0 ? e.abort_writes : 0, span[r]);
      end
      if (e.abort_writes > 0) continue;
      what = $sformatf("L %0d N %0d F %0d S %0d K %0d%s", occ_length, 1 << occ_log2n, occ_fo,
                       occ_streams, occ_k, occ_double ? " two halves" : "");
      if (e.pair)
        check(span[0] == span[1], $sformatf("%s: %0d clocks with preambles, %0d with noise",
                                            what, span[0], span[1]));
      if (rg_stall == 0 && sel_stall == 0) begin
        check(span[0] <= t_x(), $sformatf("%s: %0d clocks, T_X %0d", what, span[0], t_x()));
        if (t_x() - span[0] < worst_margin || worst_margin < 0) begin
          worst_margin = t_x() - span[0];
          worst_case = $sformatf("%s: %0d of T_X %0d", what, span[0], t_x());
        end
      end
      $display("%s: %0d clocks (T_X %0d), %0d errors", what, span[0], t_x(),
               errors - errors_before);
    end
  endtask

  task automatic reset_dut(input int clocks);
    rst_n = 1'b0;
    cf_valid = 1'b0;
    sel_valid = 1'b0;
    repeat (clocks) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic finish_test();
    $display("%0d occasions, %0d checks, %0d errors, %0d store words compared, %0d reads, %0d writes",
             occasions_run, checks, errors, words_checked, reads, writes);
    $display("%0d element words changed by the reference, %0d clipped", elements_changed,
             elements_clipped);
    if (worst_margin >= 0) $display("MEASURE canceller T_X margin %0d clocks, worst %s",
                                    worst_margin, worst_case);
    if (errors == 0 && checks > 0 && occasions_run > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endtask

  // scenarios

  int unsigned test_seed;

  function automatic entry_t entry(input int tag, input int lcode, input int log2n,
                                   input int fdm_log2, input int smask, input int k,
                                   input int half, input int seed);
    entry_t e;
    e.tag = tag % 16;
    e.lcode = lcode;
    e.log2n = log2n;
    e.fdm_log2 = fdm_log2;
    e.smask = smask;
    e.k = k;
    e.half = half;
    e.desc_seed = seed;
    e.seed = seed;
    e.empty = 25;
    e.same_root = 20;
    e.pos_mode = 3;
    e.kind = KIND_STRONG;
    e.pair = 1;
    e.abort_writes = 0;
    e.order = -1;
    e.settle = 8;
    e.stall_free_start = 0;
    return e;
  endfunction

  // a size the modes allow
  function automatic entry_t random_entry(input int tag, input int seed);
    int lcode;
    int log2n;
    desc_state = seed;
    lcode = pick(0, 3);
    case (lcode)
      0: log2n = pick(11, 12);
      1: log2n = pick(11, 12);
      2: log2n = pick(0, 1) ? 13 : 11;
      default: log2n = pick(12, 13);
    endcase
    return entry(tag, lcode, log2n, pick(0, lcode == 3 ? 2 : 3), pick(1, 255), pick(1, 4),
                 pick(0, 1), seed + 1);
  endfunction

  function automatic void plan_basic(input int count);
    for (int i = 0; i < count; i++) begin
      entry_t e = random_entry(i, test_seed + 977 * i);
      if (i % 3 == 2) e.kind = KIND_WEAK;
      plan.push_back(e);
    end
  endfunction

  // every length, one and eight streams, K from 1 to 4
  function automatic void plan_sizes();
    int seed = test_seed;
    for (int lcode = 0; lcode < 4; lcode++)
      for (int k = 1; k <= 4; k++)
        for (int wide = 0; wide < 2; wide++) begin
          entry_t e;
          desc_state = seed;
          e = entry(seed, lcode, lcode == 0 ? 11 : (lcode == 2 ? 13 : 12), 0,
                    wide ? 255 : 1 << pick(0, 7), k, pick(0, 1), seed);
          e.empty = 20;
          e.same_root = 0;
          plan.push_back(e);
          seed++;
        end
  endfunction

  // FDM 1 to 8, one-half and two-half occasions
  function automatic void plan_fdm();
    int seed = test_seed;
    for (int i = 0; i < 8; i++)
      for (int fdm_log2 = 0; fdm_log2 < 4; fdm_log2++) begin
        int lcode = i / 2;
        if (lcode == 3 && fdm_log2 == 3) continue;
        desc_state = seed;
        plan.push_back(entry(seed, lcode, lcode == 0 ? 11 : 13, fdm_log2,
                             i % 2 ? 255 : pick(1, 255), pick(1, 4), i % 2, seed));
        seed++;
      end
  endfunction

  // empty slots, shared roots, positions at both ends of the profile, and
  // every slot empty
  function automatic void plan_slots();
    int seed = test_seed;
    entry_t e;
    for (int pos_mode = 0; pos_mode < 3; pos_mode++)
      for (int lcode = 0; lcode < 4; lcode++) begin
        desc_state = seed;
        e = entry(seed, lcode, lcode == 0 ? 11 : 13, lcode == 3 ? 1 : 2, pick(1, 255), 4,
                  pick(0, 1), seed);
        e.empty = pos_mode == 0 ? 50 : 10;
        e.same_root = 60;
        e.pos_mode = pos_mode;
        plan.push_back(e);
        seed++;
      end
    e = entry(seed, 2, 13, 1, 8'h81, 3, 1, seed);
    e.empty = 100;
    e.same_root = 0;
    e.pos_mode = 0;
    plan.push_back(e);
  endfunction

  // full-scale words, so that the subtraction clips
  function automatic void plan_saturation();
    int seed = test_seed;
    for (int lcode = 0; lcode < 4; lcode++) begin
      entry_t e;
      desc_state = seed;
      e = entry(seed, lcode, lcode == 0 ? 11 : 13, 1, pick(1, 255), pick(1, 4), pick(0, 1), seed);
      e.kind = KIND_FULL;
      e.empty = 0;
      e.same_root = 0;
      plan.push_back(e);
      seed++;
    end
  endfunction

  // a reset in the middle of an occasion, the next occasion's cf or first
  // slot in the first clock after it
  function automatic void plan_reset();
    int seed = test_seed;
    for (int i = 0; i < 4; i++) begin
      entry_t e;
      desc_state = seed;
      e = entry(seed, i, i == 0 ? 11 : 13, i == 3 ? 1 : 2, 255, pick(1, 4), i % 2, seed);
      e.pair = 0;
      e.abort_writes = pick(1, 400);
      plan.push_back(e);
      e = random_entry(seed + 1, seed + 1);
      e.pair = 0;
      e.order = i % 2;
      e.stall_free_start = 1;
      plan.push_back(e);
      seed += 2;
    end
    plan_basic(2);
  endfunction

  // occasions one after the other, the next starting one clock after done,
  // alternating halves
  function automatic void plan_back_to_back();
    int half = 0;
    for (int i = 0; i < 12; i++) begin
      entry_t e = random_entry(i, test_seed + 31 * i);
      int words = (seq_len(e.lcode) + 3) / 4 + 1;
      e.pair = 0;
      e.settle = 0;
      if ((1 << e.fdm_log2) * words > DEPTH) begin
        half = 0;
      end else begin
        e.half = half;
        half = 1 - half;
      end
      if (i % 4 == 0) e.kind = KIND_NOISE;
      plan.push_back(e);
    end
  endfunction

  // the largest T_X of every length
  function automatic void plan_latency();
    int seed = test_seed;
    for (int lcode = 0; lcode < 4; lcode++) begin
      entry_t e = entry(seed, lcode, lcode == 0 ? 11 : 13, lcode == 3 ? 2 : 3, 255, 4, 0, seed);
      e.empty = 10;
      plan.push_back(e);
      seed++;
    end
  endfunction

  string name;
  int unsigned seed_override;

  // +CANC_SEED=n replaces the test's seed, for runs beyond the list
  initial begin
    if (!$value$plusargs("IPR_TEST=%s", name)) name = "";
    if (!$value$plusargs("CANC_SEED=%d", seed_override)) seed_override = 0;
    foreach (header[i]) header[i] = '0;
    case (name)
      "canc_basic": begin
        test_seed = seed_override ? seed_override : 101;
        rg_stall = 30;
        sel_stall = 30;
        plan_basic(10);
      end
      "canc_sizes": begin
        test_seed = seed_override ? seed_override : 202;
        plan_sizes();
      end
      "canc_fdm": begin
        test_seed = seed_override ? seed_override : 303;
        rg_stall = 20;
        sel_stall = 40;
        plan_fdm();
      end
      "canc_slots": begin
        test_seed = seed_override ? seed_override : 404;
        rg_stall = 10;
        sel_stall = 20;
        plan_slots();
      end
      "canc_saturation": begin
        test_seed = seed_override ? seed_override : 505;
        plan_saturation();
      end
      "canc_reset": begin
        test_seed = seed_override ? seed_override : 606;
        rg_stall = 20;
        sel_stall = 20;
        plan_reset();
      end
      "canc_back_to_back": begin
        test_seed = seed_override ? seed_override : 707;
        plan_back_to_back();
      end
      "canc_latency": begin
        test_seed = seed_override ? seed_override : 808;
        plan_latency();
      end
      default: begin
        $display("TEST FAILED: no scenario for test '%s'", name);
        $finish;
      end
    endcase
    repeat (3) @(negedge clk);
    reset_dut(5);
    @(negedge clk);
    run_plan();
    repeat (8) @(negedge clk);
    finish_test();
  end

endmodule

module tb_canceller;
  canceller_bench bench ();
endmodule
