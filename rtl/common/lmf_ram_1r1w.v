// RAM with one read and one write port, held in flops up to 4,096 bits and in ASAP7 fakeregfile
// macros above that.
module lmf_ram_1r1w #(
    parameter DEPTH = 64,
    parameter WIDTH = 32,
    parameter ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire                  clk,
    input  wire                  re,
    input  wire [ADDR_WIDTH-1:0] raddr,
    output wire [     WIDTH-1:0] rdata,
    input  wire                  we,
    input  wire [ADDR_WIDTH-1:0] waddr,
    input  wire [     WIDTH-1:0] wdata
);

  localparam FLOP_MAX_BITS = 4096;

  // MACRO KINDS
  localparam KIND_FLOPS = 0;
  localparam KIND_128X64 = 1;
  localparam KIND_64X64 = 2;
  localparam KIND_32X46 = 3;
  localparam KIND_COUNT = 4;

  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        KIND_128X64: macro_depth = 128;
        KIND_64X64: macro_depth = 64;
        KIND_32X46: macro_depth = 32;
        default: macro_depth = DEPTH;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        KIND_128X64: macro_width = 64;
        KIND_64X64: macro_width = 64;
        KIND_32X46: macro_width = 46;
        default: macro_width = WIDTH;
      endcase
    end
  endfunction

  // Footprint in units of 0.01 um^2, from the LEF size plus the 2 um placement halo on each side.
  function integer macro_footprint;
    input integer kind;
    begin
      case (kind)
        KIND_128X64: macro_footprint = 46474;
        KIND_64X64: macro_footprint = 39552;
        KIND_32X46: macro_footprint = 20966;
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

  // Smallest footprint wins, the first kind on a tie.
  function integer choose_kind;
    input integer unused;
    integer kind;
    begin
      if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin
        choose_kind = KIND_FLOPS;
      end else begin
        choose_kind = KIND_128X64;
        for (kind = KIND_128X64 + 1; kind < KIND_COUNT; kind = kind + 1) begin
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
        if (we) begin
          memory[waddr] <= wdata;
        end
        if (re) begin
          rdata_reg <= memory[raddr];
        end
      end

      assign rdata = rdata_reg;

    end else begin : g_macros

      reg [MACRO_ADDR_WIDTH+BANK_WIDTH-1:0] full_raddr;
      reg [MACRO_ADDR_WIDTH+BANK_WIDTH-1:0] full_waddr;
      wire [MACRO_ADDR_WIDTH-1:0] macro_raddr;
      wire [MACRO_ADDR_WIDTH-1:0] macro_waddr;
      wire [BANK_WIDTH-1:0] read_bank;
      wire [BANK_WIDTH-1:0] write_bank;
      wire [BANKS-1:0] read_bank_enable;
      wire [BANKS-1:0] write_bank_enable;
      reg [TILE_WIDTH-1:0] padded_wdata;
      wire [BANKS*TILE_WIDTH-1:0] bank_rdata;
      reg [BANK_WIDTH-1:0] read_bank_reg;
      // Padding columns of the last slice are written as zero and never read.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [TILE_WIDTH-1:0] read_tile;
      /* verilator lint_on UNUSEDSIGNAL */

      // ADDRESS AND DATA SPLIT
      always @* begin
        full_raddr = {(MACRO_ADDR_WIDTH + BANK_WIDTH) {1'b0}};
        full_raddr[ADDR_WIDTH-1:0] = raddr;
        full_waddr = {(MACRO_ADDR_WIDTH + BANK_WIDTH) {1'b0}};
        full_waddr[ADDR_WIDTH-1:0] = waddr;
        padded_wdata = {TILE_WIDTH{1'b0}};
        padded_wdata[WIDTH-1:0] = wdata;
      end

      assign macro_raddr = full_raddr[MACRO_ADDR_WIDTH-1:0];
      assign macro_waddr = full_waddr[MACRO_ADDR_WIDTH-1:0];
      assign read_bank   = full_raddr[MACRO_ADDR_WIDTH+BANK_WIDTH-1:MACRO_ADDR_WIDTH];
      assign write_bank  = full_waddr[MACRO_ADDR_WIDTH+BANK_WIDTH-1:MACRO_ADDR_WIDTH];

      // MACRO TILES
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        localparam [BANK_WIDTH-1:0] BANK_INDEX = bank;
        assign read_bank_enable[bank]  = re && (read_bank == BANK_INDEX);
        assign write_bank_enable[bank] = we && (write_bank == BANK_INDEX);
        for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
          if (KIND == KIND_128X64) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (read_bank_enable[bank]),
                .raddr_in (macro_raddr),
                .rdata_out(bank_rdata[(bank*SLICES+slice)*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (write_bank_enable[bank]),
                .waddr_in (macro_waddr),
                .wdata_in (padded_wdata[slice*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end else if (KIND == KIND_64X64) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (read_bank_enable[bank]),
                .raddr_in (macro_raddr),
                .rdata_out(bank_rdata[(bank*SLICES+slice)*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (write_bank_enable[bank]),
                .waddr_in (macro_waddr),
                .wdata_in (padded_wdata[slice*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end else if (KIND == KIND_32X46) begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (read_bank_enable[bank]),
                .raddr_in (macro_raddr),
                .rdata_out(bank_rdata[(bank*SLICES+slice)*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (write_bank_enable[bank]),
                .waddr_in (macro_waddr),
                .wdata_in (padded_wdata[slice*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end
        end
      end

      // READ SELECT
      always @(posedge clk) begin
        if (re) begin
          read_bank_reg <= read_bank;
        end
      end

      assign read_tile = bank_rdata[read_bank_reg*TILE_WIDTH+:TILE_WIDTH];
      assign rdata = read_tile[WIDTH-1:0];

    end
  endgenerate

endmodule
