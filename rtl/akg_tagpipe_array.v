// Tag array with duplicated SECDED copies
`include "akg_defs.vh"

module akg_tagpipe_array #(
    parameter WAYS = 16,
    parameter SETS = 2048,
    parameter SET_W = $clog2(SETS),
    parameter TAG_W = `AKG_LINE_W - SET_W,
    parameter ENTRY_W = TAG_W + 2,
    parameter CHK_W = (ENTRY_W <= 26) ? 6 : 7,
    parameter COPY_W = ENTRY_W + CHK_W,
    parameter ROW_W = 2 * COPY_W
) (
    input wire clk,
    input wire rd_en,
    input wire [SET_W-1:0] rd_set,
    input wire [WAYS-1:0] wr_en,
    input wire [WAYS-1:0] wr_sel,
    input wire [SET_W-1:0] wr_set,
    input wire [ENTRY_W-1:0] wr_entry_a,
    input wire [ENTRY_W-1:0] wr_entry_b,
    output wire [WAYS*ENTRY_W-1:0] t3_entry,
    output wire [WAYS*ENTRY_W-1:0] t3_copy0,
    output wire [WAYS*ENTRY_W-1:0] t3_copy1,
    output wire [WAYS-1:0] t3_copy0_taken,
    output reg [WAYS-1:0] t3_ce,
    output reg [WAYS-1:0] t3_ue
);

  wire [CHK_W-1:0] check_a;
  wire [CHK_W-1:0] check_b;
  wire [ROW_W-1:0] row_a;
  wire [ROW_W-1:0] row_b;
  wire [WAYS*ROW_W-1:0] rdata;
  wire [WAYS*ENTRY_W-1:0] t2_fixed0;
  wire [WAYS*ENTRY_W-1:0] t2_fixed1;
  wire [WAYS-1:0] t2_take0;
  reg [WAYS*ENTRY_W-1:0] t3_fixed0;
  reg [WAYS*ENTRY_W-1:0] t3_fixed1;
  reg [WAYS-1:0] t3_take0;
  wire [WAYS-1:0] t2_ce;
  wire [WAYS-1:0] t2_ue;

  // Encode the two write rows
  akg_secded_enc #(
      .DATA_W(ENTRY_W),
      .CHK_W (CHK_W)
  ) u_enc_a (
      .data (wr_entry_a),
      .check(check_a)
  );

  akg_secded_enc #(
      .DATA_W(ENTRY_W),
      .CHK_W (CHK_W)
  ) u_enc_b (
      .data (wr_entry_b),
      .check(check_b)
  );

  assign row_a = {check_a, wr_entry_a, check_a, wr_entry_a};
  assign row_b = {check_b, wr_entry_b, check_b, wr_entry_b};

  genvar w;
  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_way
      wire [COPY_W-1:0] copy0;
      wire [COPY_W-1:0] copy1;
      wire [ENTRY_W-1:0] fixed0;
      wire [ENTRY_W-1:0] fixed1;
      // The parity flip is formed again below, and only the syndrome bits of
      // the second encoders are used
      /* verilator lint_off UNUSEDSIGNAL */
      wire single0;
      wire single1;
      wire [CHK_W-1:0] expect0;
      wire [CHK_W-1:0] expect1;
      /* verilator lint_on UNUSEDSIGNAL */
      wire double0;
      wire double1;
      wire clean0;
      wire clean1;
      wire flip0;
      wire flip1;
      wire quiet0;
      wire quiet1;
      wire fast_double0;

      // Tag RAM of this way
      akg_ram_sp #(
          .DEPTH(SETS),
          .WIDTH(ROW_W)
      ) u_ram (
          .clk  (clk),
          .en   (rd_en || wr_en[w]),
          .we   (wr_en[w]),
          .addr (wr_en[w] ? wr_set : rd_set),
          .wdata(wr_sel[w] ? row_b : row_a),
          .rdata(rdata[w*ROW_W+:ROW_W])
      );

      assign copy0 = rdata[w*ROW_W+:COPY_W];
      assign copy1 = rdata[w*ROW_W+COPY_W+:COPY_W];

      // Correct both copies
      akg_secded_dec #(
          .DATA_W(ENTRY_W),
          .CHK_W (CHK_W)
      ) u_dec0 (
          .data        (copy0[ENTRY_W-1:0]),
          .check       (copy0[COPY_W-1:ENTRY_W]),
          .corrected   (fixed0),
          .single_error(single0),
          .double_error(double0)
      );

      akg_secded_dec #(
          .DATA_W(ENTRY_W),
          .CHK_W (CHK_W)
      ) u_dec1 (
          .data        (copy1[ENTRY_W-1:0]),
          .check       (copy1[COPY_W-1:ENTRY_W]),
          .corrected   (fixed1),
          .single_error(single1),
          .double_error(double1)
      );

      // Classify each copy from its own parity and syndrome
      // The overall parity of a copy equals the decoder's parity flip, and a
      // zero syndrome check is shallower than the decoder's error flags, so
      // the copy select below is ready earlier for its wide fan-out.
      akg_secded_enc #(
          .DATA_W(ENTRY_W),
          .CHK_W (CHK_W)
      ) u_chk0 (
          .data (copy0[ENTRY_W-1:0]),
          .check(expect0)
      );

      akg_secded_enc #(
          .DATA_W(ENTRY_W),
          .CHK_W (CHK_W)
      ) u_chk1 (
          .data (copy1[ENTRY_W-1:0]),
          .check(expect1)
      );

      assign flip0 = ^copy0;
      assign flip1 = ^copy1;
      assign quiet0 = expect0[CHK_W-2:0] == copy0[COPY_W-2:ENTRY_W];
      assign quiet1 = expect1[CHK_W-2:0] == copy1[COPY_W-2:ENTRY_W];

      // Choose a copy, a clean one first
      assign clean0 = !flip0 && quiet0;
      assign clean1 = !flip1 && quiet1;
      assign fast_double0 = !flip0 && !quiet0;
      assign t2_take0[w] = clean0 || (!clean1 && !fast_double0);
      assign t2_fixed0[w*ENTRY_W+:ENTRY_W] = fixed0;
      assign t2_fixed1[w*ENTRY_W+:ENTRY_W] = fixed1;

      // Select the chosen copy after the T3 register
      // Both corrected copies are registered and the choice is applied in T3,
      // because its fan-out to every entry bit would end T2 too late.
      assign t3_entry[w*ENTRY_W+:ENTRY_W] = t3_take0[w] ?
          t3_fixed0[w*ENTRY_W+:ENTRY_W] : t3_fixed1[w*ENTRY_W+:ENTRY_W];
      assign t2_ce[w] = !(clean0 && clean1) && !(double0 && double1);
      assign t2_ue[w] = double0 && double1;
    end
  endgenerate

  // Export both corrected copies for compares that select late
  assign t3_copy0 = t3_fixed0;
  assign t3_copy1 = t3_fixed1;
  assign t3_copy0_taken = t3_take0;

  // Register the corrected copies into T3
  always @(posedge clk) begin
    t3_fixed0 <= t2_fixed0;
    t3_fixed1 <= t2_fixed1;
    t3_take0  <= t2_take0;
    t3_ce     <= t2_ce;
    t3_ue     <= t2_ue;
  end

endmodule
