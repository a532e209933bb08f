// AXI4-Lite register slave, register bus master, global registers and interrupt.
`include "lmf_defs.vh"

module lmf_host_top (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite slave
    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    input  wire [`LMF_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                 2:0] s_axil_awprot,
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    input  wire [`LMF_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [                 3:0] s_axil_wstrb,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    output wire [                 1:0] s_axil_bresp,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    input  wire [`LMF_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire [                 2:0] s_axil_arprot,
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,
    output wire [`LMF_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp,

    // register bus
    output wire                        reg_wr_valid,
    output wire                        reg_rd_valid,
    output wire [`LMF_AXIL_ADDR_W-1:0] reg_addr,
    output wire [`LMF_AXIL_DATA_W-1:0] reg_wdata,
    input  wire [`LMF_AXIL_DATA_W-1:0] ctx_reg_rdata,
    input  wire [`LMF_AXIL_DATA_W-1:0] cmd_reg_rdata,
    input  wire [`LMF_AXIL_DATA_W-1:0] key_reg_rdata,
    input  wire [`LMF_AXIL_DATA_W-1:0] rel_reg_rdata,

    // status inputs
    input wire spm_init_done,
    input wire dma_idle,
    input wire key_idle,
    input wire ring_idle,
    input wire rel_fatal,

    // completion record events
    input wire                  rec_evt_valid,
    input wire [`LMF_CTX_W-1:0] rec_evt_ctx,
    input wire                  rec_evt_fault,

    output wire [`LMF_CTXS-1:0] ctx_halt,
    output wire                 irq
);

  localparam ADDR_W = `LMF_AXIL_ADDR_W;
  localparam DATA_W = `LMF_AXIL_DATA_W;
  localparam CTXS = `LMF_CTXS;

  // GLOBAL REGISTER MAP
  localparam [ADDR_W-1:0] ADDR_ID = 16'h0000;
  localparam [ADDR_W-1:0] ADDR_STATUS = 16'h0004;
  localparam [ADDR_W-1:0] ADDR_IRQ_STATUS = 16'h0008;
  localparam [ADDR_W-1:0] ADDR_IRQ_MASK = 16'h000C;
  localparam [ADDR_W-1:0] ADDR_IRQ_CTRL = 16'h0010;
  localparam [ADDR_W-1:0] ADDR_HALT = 16'h0014;
  localparam [DATA_W-1:0] ID_VALUE = 32'h4C4D_4601;
  localparam WORD_LSB = 2;
  localparam DONE_LSB = 0;
  localparam FAULT_LSB = 16;
  localparam [CTXS-1:0] CTX_ONE_HOT = 1;

  // AXI4-LITE CHANNEL STATE
  reg               aw_full_reg;
  reg  [ADDR_W-1:0] aw_addr_reg;
  reg               w_full_reg;
  reg  [DATA_W-1:0] w_data_reg;
  reg               b_valid_reg;
  reg               ar_full_reg;
  reg  [ADDR_W-1:0] ar_addr_reg;
  reg               read_wait_reg;  // read strobe sent, data due this cycle
  reg               r_valid_reg;
  reg  [DATA_W-1:0] r_data_reg;
  reg               write_first_reg;  // write wins the next tie

  wire              aw_take;
  wire              w_take;
  wire              ar_take;
  wire              write_ready;
  wire              read_ready;
  wire              issue_write;
  wire              issue_read;

  // Ready is gated by rst_n so that nothing is accepted in reset, while an address presented in the
  // first cycle after reset is still taken.
  assign s_axil_awready = rst_n && !aw_full_reg;
  assign s_axil_wready = rst_n && !w_full_reg;
  assign s_axil_arready = rst_n && !ar_full_reg;
  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take = s_axil_wvalid && s_axil_wready;
  assign ar_take = s_axil_arvalid && s_axil_arready;

  // ONE ACCESS PER CYCLE
  assign write_ready = aw_full_reg && w_full_reg && !b_valid_reg;
  assign read_ready = ar_full_reg && !read_wait_reg && !r_valid_reg;
  assign issue_write = write_ready && (write_first_reg || !read_ready);
  assign issue_read = read_ready && !issue_write;

  assign reg_wr_valid = issue_write;
  assign reg_rd_valid = issue_read;
  assign reg_addr = issue_write ? aw_addr_reg : ar_addr_reg;
  assign reg_wdata = w_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_full_reg     <= 1'b0;
      aw_addr_reg     <= {ADDR_W{1'b0}};
      w_full_reg      <= 1'b0;
      w_data_reg      <= {DATA_W{1'b0}};
      b_valid_reg     <= 1'b0;
      ar_full_reg     <= 1'b0;
      ar_addr_reg     <= {ADDR_W{1'b0}};
      read_wait_reg   <= 1'b0;
      write_first_reg <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_full_reg <= 1'b1;
        aw_addr_reg <= {s_axil_awaddr[ADDR_W-1:WORD_LSB], {WORD_LSB{1'b0}}};
      end else if (issue_write) begin
        aw_full_reg <= 1'b0;
      end

      if (w_take) begin
        w_full_reg <= 1'b1;
        w_data_reg <= s_axil_wdata;
      end else if (issue_write) begin
        w_full_reg <= 1'b0;
      end

      if (issue_write) begin
        b_valid_reg <= 1'b1;
      end else if (s_axil_bready) begin
        b_valid_reg <= 1'b0;
      end

      if (ar_take) begin
        ar_full_reg <= 1'b1;
        ar_addr_reg <= {s_axil_araddr[ADDR_W-1:WORD_LSB], {WORD_LSB{1'b0}}};
      end else if (issue_read) begin
        ar_full_reg <= 1'b0;
      end

      read_wait_reg <= issue_read;

      if (issue_write) begin
        write_first_reg <= 1'b0;
      end else if (issue_read) begin
        write_first_reg <= 1'b1;
      end
    end
  end

  // GLOBAL REGISTERS
  reg  [CTXS-1:0] done_reg;
  reg  [CTXS-1:0] fault_reg;
  reg  [CTXS-1:0] done_mask_reg;
  reg  [CTXS-1:0] fault_mask_reg;
  reg             fatal_en_reg;
  reg  [CTXS-1:0] halt_reg;
  reg             init_done_reg;
  reg             idle_reg;
  reg             fatal_reg;
  reg             irq_reg;
  wire [CTXS-1:0] done_set;
  wire [CTXS-1:0] fault_set;
  wire [CTXS-1:0] done_clear;
  wire [CTXS-1:0] fault_clear;
  wire [CTXS-1:0] event_select;
  wire            write_irq_status;

  assign write_irq_status = issue_write && (aw_addr_reg == ADDR_IRQ_STATUS);
  assign done_clear = write_irq_status ? w_data_reg[DONE_LSB+:CTXS] : {CTXS{1'b0}};
  assign fault_clear = write_irq_status ? w_data_reg[FAULT_LSB+:CTXS] : {CTXS{1'b0}};
  assign event_select = CTX_ONE_HOT << rec_evt_ctx;
  assign done_set = (rec_evt_valid && !rec_evt_fault) ? event_select : {CTXS{1'b0}};
  assign fault_set = (rec_evt_valid && rec_evt_fault) ? event_select : {CTXS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg       <= {CTXS{1'b0}};
      fault_reg      <= {CTXS{1'b0}};
      done_mask_reg  <= {CTXS{1'b0}};
      fault_mask_reg <= {CTXS{1'b0}};
      fatal_en_reg   <= 1'b0;
      halt_reg       <= {CTXS{1'b0}};
      init_done_reg  <= 1'b0;
      idle_reg       <= 1'b0;
      fatal_reg      <= 1'b0;
      irq_reg        <= 1'b0;
    end else begin
      // a new event wins over a clear of the same bit
      done_reg <= (done_reg & ~done_clear) | done_set;
      fault_reg <= (fault_reg & ~fault_clear) | fault_set;
      init_done_reg <= spm_init_done;
      idle_reg <= dma_idle && key_idle && ring_idle;
      fatal_reg <= rel_fatal;
      irq_reg       <= (|(done_reg & done_mask_reg)) || (|(fault_reg & fault_mask_reg)) ||
                       (fatal_reg && fatal_en_reg);
      if (issue_write) begin
        case (aw_addr_reg)
          ADDR_IRQ_MASK: begin
            done_mask_reg  <= w_data_reg[DONE_LSB+:CTXS];
            fault_mask_reg <= w_data_reg[FAULT_LSB+:CTXS];
          end
          ADDR_IRQ_CTRL: fatal_en_reg <= w_data_reg[0];
          ADDR_HALT: halt_reg <= w_data_reg[CTXS-1:0];
          default: ;
        endcase
      end
    end
  end

  // READ PATH
  reg  [DATA_W-1:0] own_rdata_reg;
  wire [DATA_W-1:0] status_word;

  assign status_word = {{(DATA_W - 3) {1'b0}}, fatal_reg, idle_reg, init_done_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      own_rdata_reg <= {DATA_W{1'b0}};
    end else if (issue_read) begin
      case (ar_addr_reg)
        ADDR_ID: own_rdata_reg <= ID_VALUE;
        ADDR_STATUS: own_rdata_reg <= status_word;
        ADDR_IRQ_STATUS: own_rdata_reg <= {fault_reg, done_reg};
        ADDR_IRQ_MASK: own_rdata_reg <= {fault_mask_reg, done_mask_reg};
        ADDR_IRQ_CTRL: own_rdata_reg <= {{(DATA_W - 1) {1'b0}}, fatal_en_reg};
        ADDR_HALT: own_rdata_reg <= {{(DATA_W - CTXS) {1'b0}}, halt_reg};
        default: own_rdata_reg <= {DATA_W{1'b0}};
      endcase
    end else begin
      own_rdata_reg <= {DATA_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= 1'b0;
      r_data_reg  <= {DATA_W{1'b0}};
    end else if (read_wait_reg) begin
      r_valid_reg <= 1'b1;
      r_data_reg  <= own_rdata_reg | ctx_reg_rdata | cmd_reg_rdata | key_reg_rdata | rel_reg_rdata;
    end else if (s_axil_rready) begin
      r_valid_reg <= 1'b0;
    end
  end

  // OUTPUTS
  // Responses are gated like the readies, so nothing is offered in the first cycle of a reset.
  assign s_axil_bvalid = rst_n && b_valid_reg;
  assign s_axil_bresp = `LMF_AXI_RESP_OKAY;
  assign s_axil_rvalid = rst_n && r_valid_reg;
  assign s_axil_rdata = r_data_reg;
  assign s_axil_rresp = `LMF_AXI_RESP_OKAY;
  assign ctx_halt = halt_reg;
  assign irq = irq_reg;

  // Protection and byte strobes are ignored, every write writes the whole register.
  wire unused_inputs = &{
    1'b0, s_axil_awprot, s_axil_arprot, s_axil_wstrb, s_axil_awaddr[1:0], s_axil_araddr[1:0]
  };

endmodule
