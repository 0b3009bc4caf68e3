// Behavioural inverse transform for the correlation path benches. It checks
// every job it receives against the reference model and answers with the
// model's transform, bins in bit-reversed quarter-column order.
module ipr_fft_core #(
    parameter DATA_W    = 18,
    parameter META_W    = 8,
    parameter LOG2N_MIN = 8,
    parameter LOG2N_MAX = 13
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                in_valid,
    output wire                in_ready,
    input  wire [8*DATA_W-1:0] in_data,
    input  wire                in_first,
    input  wire                in_last,
    input  wire [         3:0] in_log2n,
    input  wire                in_inverse,
    input  wire [  META_W-1:0] in_meta,
    input  wire [         7:0] in_exp,
    output reg                 out_valid,
    output reg  [8*DATA_W-1:0] out_data,
    output reg  [    4*13-1:0] out_index,
    output reg                 out_first,
    output reg                 out_last,
    output reg  [         3:0] out_log2n,
    output reg  [  META_W-1:0] out_meta,
    output reg  [         7:0] out_exp
);
  import corr_tb_pkg::*;

  typedef struct {
    logic [8*DATA_W-1:0] data;
    logic [4*13-1:0]     index;
    bit                  first;
    bit                  last;
    logic [3:0]          log2n;
    logic [META_W-1:0]   meta;
    logic [7:0]          exp;
  } beat_t;

  beat_t queue[$];
  int job_count[16];
  int beat;
  bit mid_job;
  bit refuse;
  int zi[2048];
  int zq[2048];

  assign in_ready = !refuse;

  task automatic finish_job();
    int tag, k, m, out_exp_value, kq;
    beat_t b;
    // the model keeps a second-search occasion under its tag plus 8
    tag = in_meta[20:17] | (in_meta[21] << 3);
    k   = job_count[tag]++;
    m   = 1 << in_log2n;
    if (k >= corr_ref_njob(tag)) begin
      check(0, $sformatf("transform job %0d of tag %0d not expected", k, tag));
    end else begin
      check(in_meta[16:14] == corr_ref_job_f(tag, k), $sformatf(
            "job %0d tag %0d: occasion %0d, expected %0d",
            k,
            tag,
            in_meta[16:14],
            corr_ref_job_f(
                tag, k
            )
            ));
      check(in_meta[13:8] == corr_ref_job_r(tag, k), $sformatf(
            "job %0d tag %0d: root %0d, expected %0d", k, tag, in_meta[13:8], corr_ref_job_r(tag, k)
            ));
      check($signed(in_exp) == corr_ref_job_exp(tag, k), $sformatf(
            "job %0d tag %0d: exponent %0d, expected %0d",
            k,
            tag,
            $signed(
                in_exp
            ),
            corr_ref_job_exp(
                tag, k
            )
            ));
      for (int e = 0; e < m; e++) begin
        longint want;
        want = corr_ref_job_point(tag, k, e);
        if (((longint'(zq[e]) & 'h3FFFF) << 18 | (longint'(zi[e]) & 'h3FFFF)) != want) begin
          check(0, $sformatf(
                "job %0d tag %0d point %0d: (%0d, %0d), expected (%0d, %0d)",
                k,
                tag,
                e,
                zi[e],
                zq[e],
                $signed(
                    want[17:0]
                ),
                $signed(
                    want[35:18]
                )
                ));
          break;
        end
      end
      check(1, "job points");
    end
    for (int e = 0; e < m; e++) corr_ref_ifft_put(e, zi[e], zq[e]);
    out_exp_value = corr_ref_ifft_run(in_log2n, $signed(in_exp));
    for (int t = 0; t < m / 4; t++) begin
      kq = bitrev(t, in_log2n - 2);
      for (int q = 0; q < 4; q++) begin
        int bin;
        bin = q * m / 4 + kq;
        b.data[2*q*DATA_W+:DATA_W] = corr_ref_ifft_i(bin);
        b.data[(2*q+1)*DATA_W+:DATA_W] = corr_ref_ifft_q(bin);
        b.index[q*13+:13] = bin;
      end
      b.first = (t == 0);
      b.last  = (t == m / 4 - 1);
      b.log2n = in_log2n;
      b.meta  = in_meta;
      b.exp   = out_exp_value;
      queue.push_back(b);
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      queue.delete();
      foreach (job_count[i]) job_count[i] = 0;
      beat      <= 0;
      mid_job   <= 1'b0;
      refuse    <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      if (in_valid && in_ready) begin
        int b_index;
        b_index = in_first ? 0 : beat;
        check(in_first == (beat == 0), "first beat flag");
        check(in_inverse, "inverse flag");
        for (int j = 0; j < 4; j++) begin
          zi[4*b_index+j] = $signed(in_data[2*j*DATA_W+:DATA_W]);
          zq[4*b_index+j] = $signed(in_data[(2*j+1)*DATA_W+:DATA_W]);
        end
        beat <= b_index + 1;
        mid_job <= !in_last;
        if (in_last) begin
          check(b_index == (1 << in_log2n) / 4 - 1, $sformatf("job of %0d beats", b_index + 1));
          finish_job();
          beat <= 0;
        end
      end
      refuse <= !(mid_job && !(in_valid && in_ready && in_last)) && !(in_valid && in_ready && !in_last)
          && ($urandom_range(
          99
      ) < core_refuse);
      if (queue.size() != 0) begin
        beat_t b;
        b = queue.pop_front();
        out_valid <= 1'b1;
        out_data  <= b.data;
        out_index <= b.index;
        out_first <= b.first;
        out_last  <= b.last;
        out_log2n <= b.log2n;
        out_meta  <= b.meta;
        out_exp   <= b.exp;
      end else begin
        out_valid <= 1'b0;
      end
    end
  end

endmodule
