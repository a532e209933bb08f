// Index part of one operand expression: offset plus strides times the loop indices and V.
`include "lmf_defs.vh"
`include "lmf_cmd_defs.vh"

module lmf_cmd_operand (
    input  wire [                  `LMF_WORD_W-1:0] expression,
    input  wire [`LMF_CMD_LOOPS*`LMF_CMD_IDX_W-1:0] indices,
    input  wire [               `LMF_CMD_IDX_W-1:0] variable,
    output wire [               `LMF_CMD_SRC_W-1:0] source,
    output wire [           `LMF_CMD_X_VALUE_W-1:0] value
);

  localparam IDX_W = `LMF_CMD_IDX_W;
  localparam STRIDE_W = `LMF_CMD_X_STRIDE_W;
  localparam VALUE_W = `LMF_CMD_X_VALUE_W;
  localparam TERMS = `LMF_CMD_LOOPS + 1;
  localparam OFFSET_W = 8;
  localparam PRODUCT_W = STRIDE_W + IDX_W + 1;

  wire [  TERMS*IDX_W-1:0] factors;
  wire [TERMS*VALUE_W-1:0] products;

  assign factors = {variable, indices};

  genvar term;
  generate
    for (term = 0; term < TERMS; term = term + 1) begin : g_term
      wire signed [STRIDE_W-1:0] stride;
      wire signed [IDX_W:0] factor;
      wire signed [PRODUCT_W-1:0] product;

      assign stride = expression[`LMF_CMD_X_STRIDE_LSB+term*STRIDE_W+:STRIDE_W];
      assign factor = {1'b0, factors[term*IDX_W+:IDX_W]};
      assign product = stride * factor;
      assign products[term*VALUE_W+:VALUE_W] = {
        {(VALUE_W - PRODUCT_W) {product[PRODUCT_W-1]}}, product
      };
    end
  endgenerate

  wire signed [OFFSET_W-1:0] offset;
  wire signed [ VALUE_W-1:0] offset_wide;

  assign offset = expression[`LMF_CMD_X_OFFSET_LSB+:OFFSET_W];
  assign offset_wide = {{(VALUE_W - OFFSET_W) {offset[OFFSET_W-1]}}, offset};
  assign source = expression[`LMF_CMD_X_SOURCE_LSB+:`LMF_CMD_SRC_W];
  assign value = offset_wide + products[0+:VALUE_W] + products[VALUE_W+:VALUE_W] +
      products[2*VALUE_W+:VALUE_W] + products[3*VALUE_W+:VALUE_W];

endmodule
