`include "ipr_defs.vh"

module ipr_rg_share #(
    parameter TW    = `IPR_TAG_W,
    parameter DEPTH = 4
) (
    input wire clk,
    input wire rst_n,

    // correlator
    input  wire                        cr_req_valid,
    output wire                        cr_req_ready,
    input  wire [              TW-1:0] cr_req_tag,
    input  wire [`IPR_ROOT_SLOT_W-1:0] cr_req_root,
    input  wire [    `IPR_LCODE_W-1:0] cr_req_lcode,
    output wire                        cr_valid,
    input  wire                        cr_ready,
    output wire [   8*`IPR_ROOT_W-1:0] cr_data,
    output wire                        cr_last,

    // canceller
    input  wire                        cx_req_valid,
    output wire                        cx_req_ready,
    input  wire [              TW-1:0] cx_req_tag,
    input  wire [`IPR_ROOT_SLOT_W-1:0] cx_req_root,
    input  wire [    `IPR_LCODE_W-1:0] cx_req_lcode,
    output wire                        cx_valid,
    input  wire                        cx_ready,
    output wire [   8*`IPR_ROOT_W-1:0] cx_data,
    output wire                        cx_last,

    // root generator
    output wire                        rg_req_valid,
    input  wire                        rg_req_ready,
    output wire [              TW-1:0] rg_req_tag,
    output wire [`IPR_ROOT_SLOT_W-1:0] rg_req_root,
    output wire [    `IPR_LCODE_W-1:0] rg_req_lcode,
    input  wire                        rg_valid,
    output wire                        rg_ready,
    input  wire [   8*`IPR_ROOT_W-1:0] rg_data,
    input  wire                        rg_last
);

  localparam OWNER_CR = 1'b0;
  localparam OWNER_CX = 1'b1;

  // A request that the generator has not taken keeps its grant, so the
  // generator sees a stable request even when the correlator asks meanwhile.
  reg  hold_reg;
  reg  hold_owner_reg;
  wire pick = hold_reg ? hold_owner_reg : (cr_req_valid ? OWNER_CR : OWNER_CX);

  wire owner_ready;
  wire picked_valid = (pick == OWNER_CX) ? cx_req_valid : cr_req_valid;

  assign rg_req_valid = picked_valid && owner_ready;
  assign rg_req_tag   = (pick == OWNER_CX) ? cx_req_tag : cr_req_tag;
  assign rg_req_root  = (pick == OWNER_CX) ? cx_req_root : cr_req_root;
  assign rg_req_lcode = (pick == OWNER_CX) ? cx_req_lcode : cr_req_lcode;
  assign cr_req_ready = (pick == OWNER_CR) && owner_ready && rg_req_ready;
  assign cx_req_ready = (pick == OWNER_CX) && owner_ready && rg_req_ready;

  wire req_take = rg_req_valid && rg_req_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_reg       <= 1'b0;
      hold_owner_reg <= OWNER_CR;
    end else begin
      hold_reg       <= rg_req_valid && !rg_req_ready;
      hold_owner_reg <= pick;
    end
  end

  // owner of every sequence in flight, popped by its last beat
  wire owner_valid;
  wire owner_head;
  wire beat_take = rg_valid && rg_ready;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(DEPTH):0] owner_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ipr_fifo #(
      .WIDTH(1),
      .DEPTH(DEPTH)
  ) u_owner (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_take),
      .in_ready (owner_ready),
      .in_data  (pick),
      .out_valid(owner_valid),
      .out_ready(beat_take && rg_last),
      .out_data (owner_head),
      .count    (owner_count)
  );

  // beats
  assign cr_valid = rg_valid && owner_valid && (owner_head == OWNER_CR);
  assign cx_valid = rg_valid && owner_valid && (owner_head == OWNER_CX);
  assign rg_ready = owner_valid && ((owner_head == OWNER_CX) ? cx_ready : cr_ready);
  assign cr_data  = rg_data;
  assign cx_data  = rg_data;
  assign cr_last  = rg_last;
  assign cx_last  = rg_last;

endmodule
