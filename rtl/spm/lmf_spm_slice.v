// One lane of one scratchpad bank: request register, SECDED-coded RAM and checked read data.
`include "lmf_defs.vh"

module lmf_spm_slice #(
    parameter PAGES  = 2048,
    parameter ADDR_W = (PAGES > 1) ? $clog2(PAGES) : 1
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   req_valid,
    input  wire                   req_write,
    input  wire                   req_patrol,    // scrubber read or write-back
    input  wire [     ADDR_W-1:0] req_addr,
    input  wire                   req_wen,
    input  wire [`LMF_LANE_W-1:0] req_wdata,
    input  wire [     ADDR_W-1:0] scrub_addr,
    output wire                   wr_mismatch,
    output wire                   rd_valid,
    output wire                   rd_corrected,
    output wire [`LMF_LANE_W-1:0] rd_data
);

  localparam DATA_W = `LMF_WORD_W;
  localparam RES_W = `LMF_RES_W;
  localparam ECC_W = `LMF_ECC_W;
  localparam CODE_W = `LMF_CODE_W;
  localparam LANE_W = `LMF_LANE_W;
  localparam POISON_BIT = LANE_W - 1;

  reg               request_valid_reg;
  reg               request_write_reg;
  reg               request_patrol_reg;
  reg               request_wen_reg;
  reg  [ADDR_W-1:0] request_addr_reg;
  reg  [LANE_W-1:0] request_data_reg;
  reg               overwritten_reg;  // a port wrote scrub_addr since the last patrol read
  reg               read_valid_reg;
  reg               out_valid_reg;
  reg               out_corrected_reg;
  reg  [LANE_W-1:0] out_data_reg;

  wire              lane_write;
  wire              lane_poison;
  wire              residue_mismatch;
  wire              checked_bad;
  wire              patrol_drop;
  wire              ram_en;
  wire              ram_we;
  wire [CODE_W-1:0] clean_code;
  wire [CODE_W-1:0] write_code;
  wire [CODE_W-1:0] ram_rdata;
  wire [DATA_W-1:0] corrected_data;
  wire [ RES_W-1:0] corrected_residue;
  wire              single_error;
  wire              double_error;

  // REQUEST REGISTER
  always @(posedge clk) begin
    if (!rst_n) begin
      request_valid_reg  <= 1'b0;
      request_write_reg  <= 1'b0;
      request_patrol_reg <= 1'b0;
      request_wen_reg    <= 1'b0;
    end else begin
      request_valid_reg  <= req_valid;
      request_write_reg  <= req_write;
      request_patrol_reg <= req_patrol;
      request_wen_reg    <= req_wen;
    end
  end

  always @(posedge clk) begin
    if (req_valid) begin
      request_addr_reg <= req_addr;
    end
    if (req_valid & req_write) begin
      request_data_reg <= req_wdata;
    end
  end

  // WRITE CHECK
  lmf_res_check u_check (
      .data    (request_data_reg[DATA_W-1:0]),
      .residue (request_data_reg[DATA_W+:RES_W]),
      .mismatch(residue_mismatch)
  );

  assign lane_write  = request_valid_reg & request_write_reg & request_wen_reg;
  assign lane_poison = request_data_reg[POISON_BIT];

  // A poison bit on a word whose residue matches can be an upset after the unit's last check, so
  // it fails like a mismatch and the operation is reissued. A unit that writes real poison has
  // already recorded ST_UNCORR, which ranks above the failure. A poisoned word with a mismatching
  // residue is stored as poison and never fails.
  assign checked_bad = residue_mismatch ^ lane_poison;
  assign wr_mismatch = lane_write & ~request_patrol_reg & checked_bad;

  // A scrubber write-back of a word that a port wrote after the patrol read would bring back old
  // data, and one that fails its own check would store a bad word as good. Both are dropped, which
  // leaves the word as the port wrote it or as it was read.
  assign patrol_drop = request_patrol_reg & (checked_bad | overwritten_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      overwritten_reg <= 1'b0;
    end else if (request_valid_reg & request_patrol_reg & ~request_write_reg) begin
      overwritten_reg <= 1'b0;
    end else if (lane_write & ~request_patrol_reg & (request_addr_reg == scrub_addr)) begin
      overwritten_reg <= 1'b1;
    end
  end

  // ENCODE
  lmf_secded_enc u_enc (
      .data(request_data_reg[DATA_W-1:0]),
      .code(clean_code)
  );

  assign write_code = {clean_code[DATA_W+:ECC_W] ^ {ECC_W{lane_poison}}, clean_code[DATA_W-1:0]};

  // RAM
  assign ram_we = lane_write & ~patrol_drop;
  assign ram_en = request_valid_reg & (~request_write_reg | ram_we);

  lmf_ram_sp #(
      .DEPTH(PAGES),
      .WIDTH(CODE_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (request_addr_reg),
      .wdata(write_code),
      .rdata(ram_rdata)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= request_valid_reg & ~request_write_reg;
    end
  end

  // DECODE AND RESIDUE
  // The residue is formed from the corrected word in the decoder's own cycle, so no register
  // holds corrected data without its residue.
  lmf_secded_dec u_dec (
      .code  (ram_rdata),
      .data  (corrected_data),
      .single(single_error),
      .double(double_error)
  );

  lmf_res127 #(
      .WIDTH(DATA_W)
  ) u_residue (
      .value  (corrected_data),
      .residue(corrected_residue)
  );

  // READ DATA
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg     <= 1'b0;
      out_corrected_reg <= 1'b0;
    end else begin
      out_valid_reg     <= read_valid_reg;
      out_corrected_reg <= read_valid_reg & single_error;
    end
  end

  // A poisoned word leaves with bit 0 of its residue inverted, which is always one off modulo 127.
  // An upset that clears the poison bit further on then fails the next residue check instead of
  // passing the word as good.
  always @(posedge clk) begin
    if (read_valid_reg) begin
      out_data_reg <= {
        double_error, corrected_residue ^ {{(RES_W - 1) {1'b0}}, double_error}, corrected_data
      };
    end
  end

  assign rd_valid = out_valid_reg;
  assign rd_corrected = out_corrected_reg;
  assign rd_data = out_data_reg;

endmodule
