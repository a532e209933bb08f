// Single-port RAM, held in flops up to 4,096 bits and in ASAP7 fakeram macros above that.
module lmf_ram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 32,
    parameter ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire                  clk,
    input  wire                  en,
    input  wire                  we,
    input  wire [ADDR_WIDTH-1:0] addr,
    input  wire [     WIDTH-1:0] wdata,
    output wire [     WIDTH-1:0] rdata
);

  localparam FLOP_MAX_BITS = 4096;

  // MACRO KINDS
  localparam KIND_FLOPS = 0;
  localparam KIND_2048X39 = 1;
  localparam KIND_256X256 = 2;
  localparam KIND_64X256 = 3;
  localparam KIND_128X64 = 4;
  localparam KIND_256X32 = 5;
  localparam KIND_64X28 = 6;
  localparam KIND_COUNT = 7;

  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        KIND_2048X39: macro_depth = 2048;
        KIND_256X256: macro_depth = 256;
        KIND_64X256: macro_depth = 64;
        KIND_128X64: macro_depth = 128;
        KIND_256X32: macro_depth = 256;
        KIND_64X28: macro_depth = 64;
        default: macro_depth = DEPTH;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        KIND_2048X39: macro_width = 39;
        KIND_256X256: macro_width = 256;
        KIND_64X256: macro_width = 256;
        KIND_128X64: macro_width = 64;
        KIND_256X32: macro_width = 32;
        KIND_64X28: macro_width = 28;
        default: macro_width = WIDTH;
      endcase
    end
  endfunction

  // Footprint in units of 0.01 um^2, from the LEF size plus the 2 um placement halo on each side.
  function integer macro_footprint;
    input integer kind;
    begin
      case (kind)
        KIND_2048X39: macro_footprint = 415070;
        KIND_256X256: macro_footprint = 327800;
        KIND_64X256: macro_footprint = 189230;
        KIND_128X64: macro_footprint = 53043;
        KIND_256X32: macro_footprint = 56856;
        KIND_64X28: macro_footprint = 18630;
        default: macro_footprint = 0;
      endcase
    end
  endfunction

  function integer tiling_cost;
    input integer kind;
    begin
      tiling_cost = ((DEPTH + macro_depth(kind) - 1) / macro_depth(kind)) *
          ((WIDTH + macro_width(kind) - 1) / macro_width(kind)) * macro_footprint(kind);
    end
  endfunction

  // The scratchpad bank shape always gets its own macro. Any other shape takes the tiling with
  // the smallest footprint, the first kind on a tie.
  function integer choose_kind;
    input integer unused;
    integer kind;
    begin
      if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin
        choose_kind = KIND_FLOPS;
      end else if (DEPTH == 2048 && WIDTH == 39) begin
        choose_kind = KIND_2048X39;
      end else begin
        choose_kind = KIND_2048X39;
        for (kind = KIND_2048X39 + 1; kind < KIND_COUNT; kind = kind + 1) begin
          if (tiling_cost(kind) < tiling_cost(choose_kind)) choose_kind = kind;
        end
      end
    end
  endfunction

  localparam KIND = choose_kind(0);
  localparam MACRO_DEPTH = macro_depth(KIND);
  localparam MACRO_WIDTH = macro_width(KIND);
  localparam MACRO_ADDR_WIDTH = (MACRO_DEPTH > 1) ? $clog2(MACRO_DEPTH) : 1;
  localparam BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam SLICES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam BANK_WIDTH = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam TILE_WIDTH = SLICES * MACRO_WIDTH;

  genvar bank;
  genvar slice;

  generate
    if (KIND == KIND_FLOPS) begin : g_flops

      // FLOP ARRAY
      reg [WIDTH-1:0] memory[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            memory[addr] <= wdata;
          end else begin
            rdata_reg <= memory[addr];
          end
        end
      end

      assign rdata = rdata_reg;

    end else begin : g_macros

      reg  [MACRO_ADDR_WIDTH+BANK_WIDTH-1:0] full_addr;
      wire [           MACRO_ADDR_WIDTH-1:0] macro_addr;
      wire [                 BANK_WIDTH-1:0] bank_index;
      wire [                      BANKS-1:0] bank_enable;
      reg  [                 TILE_WIDTH-1:0] padded_wdata;
      wire [           BANKS*TILE_WIDTH-1:0] bank_rdata;
      reg  [                 BANK_WIDTH-1:0] read_bank_reg;
      // Padding columns of the last slice are written as zero and never read.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [                 TILE_WIDTH-1:0] read_tile;
      /* verilator lint_on UNUSEDSIGNAL */

      // ADDRESS AND DATA SPLIT
      always @* begin
        full_addr = {(MACRO_ADDR_WIDTH + BANK_WIDTH) {1'b0}};
        full_addr[ADDR_WIDTH-1:0] = addr;
        padded_wdata = {TILE_WIDTH{1'b0}};
        padded_wdata[WIDTH-1:0] = wdata;
      end

      assign macro_addr = full_addr[MACRO_ADDR_WIDTH-1:0];
      assign bank_index = full_addr[MACRO_ADDR_WIDTH+BANK_WIDTH-1:MACRO_ADDR_WIDTH];

      // MACRO TILES
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        localparam [BANK_WIDTH-1:0] BANK_INDEX = bank;
        assign bank_enable[bank] = en && (bank_index == BANK_INDEX);
        for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
          if (KIND == KIND_2048X39) begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (bank_enable[bank]),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[slice*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_rdata[(bank*SLICES+slice)*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else if (KIND == KIND_256X256) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (bank_enable[bank]),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[slice*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_rdata[(bank*SLICES+slice)*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else if (KIND == KIND_64X256) begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (bank_enable[bank]),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[slice*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_rdata[(bank*SLICES+slice)*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else if (KIND == KIND_128X64) begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (bank_enable[bank]),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[slice*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_rdata[(bank*SLICES+slice)*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else if (KIND == KIND_256X32) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (bank_enable[bank]),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[slice*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_rdata[(bank*SLICES+slice)*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else if (KIND == KIND_64X28) begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (bank_enable[bank]),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[slice*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_rdata[(bank*SLICES+slice)*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        end
      end

      // READ SELECT
      always @(posedge clk) begin
        if (en && !we) begin
          read_bank_reg <= bank_index;
        end
      end

      assign read_tile = bank_rdata[read_bank_reg*TILE_WIDTH+:TILE_WIDTH];
      assign rdata = read_tile[WIDTH-1:0];

    end
  endgenerate

endmodule
