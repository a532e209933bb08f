// Synchronous valid-ready FIFO, in registers when small and in lmf_ram_1r1w when large.
module lmf_fifo #(
    parameter WIDTH = 32,
    parameter DEPTH = 4,
    parameter FLOP_MAX_BITS = 4096,
    parameter COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   s_valid,
    output wire                   s_ready,
    input  wire [      WIDTH-1:0] s_data,
    output wire                   m_valid,
    input  wire                   m_ready,
    output wire [      WIDTH-1:0] m_data,
    output wire [COUNT_WIDTH-1:0] count
);

  localparam POINTER_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [POINTER_WIDTH-1:0] LAST_ENTRY = LAST_INDEX[POINTER_WIDTH-1:0];
  localparam [POINTER_WIDTH-1:0] POINTER_ONE = 1;
  localparam integer DEPTH_VALUE = DEPTH;
  localparam [COUNT_WIDTH-1:0] FULL_COUNT = DEPTH_VALUE[COUNT_WIDTH-1:0];
  localparam [COUNT_WIDTH-1:0] COUNT_ONE = 1;

  reg  [  COUNT_WIDTH-1:0] count_reg;
  reg  [  COUNT_WIDTH-1:0] count_next;
  reg                      s_ready_reg;
  reg  [POINTER_WIDTH-1:0] write_pointer_reg;
  reg  [POINTER_WIDTH-1:0] read_pointer_reg;
  wire                     push;
  wire                     pop;

  assign push = s_valid && s_ready_reg;
  assign pop  = m_valid && m_ready;

  // OCCUPANCY
  always @* begin
    count_next = count_reg;
    if (push && !pop) begin
      count_next = count_reg + COUNT_ONE;
    end else if (pop && !push) begin
      count_next = count_reg - COUNT_ONE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg   <= {COUNT_WIDTH{1'b0}};
      s_ready_reg <= 1'b0;
    end else begin
      count_reg   <= count_next;
      s_ready_reg <= (count_next != FULL_COUNT);
    end
  end

  assign s_ready = s_ready_reg;
  assign count   = count_reg;

  generate
    if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops

      // REGISTER STORAGE
      reg [WIDTH-1:0] entries     [0:DEPTH-1];
      reg             m_valid_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          write_pointer_reg <= {POINTER_WIDTH{1'b0}};
          read_pointer_reg  <= {POINTER_WIDTH{1'b0}};
          m_valid_reg       <= 1'b0;
        end else begin
          if (push) begin
            write_pointer_reg <= (write_pointer_reg == LAST_ENTRY) ? {POINTER_WIDTH{1'b0}}
                                                                   : write_pointer_reg + POINTER_ONE;
          end
          if (pop) begin
            read_pointer_reg <= (read_pointer_reg == LAST_ENTRY) ? {POINTER_WIDTH{1'b0}}
                                                                 : read_pointer_reg + POINTER_ONE;
          end
          m_valid_reg <= (count_next != {COUNT_WIDTH{1'b0}});
        end
      end

      always @(posedge clk) begin
        if (push) begin
          entries[write_pointer_reg] <= s_data;
        end
      end

      assign m_valid = m_valid_reg;
      assign m_data  = entries[read_pointer_reg];

    end else begin : g_ram

      // RAM STORAGE
      // The head entry is the RAM read register itself, which holds while no read is issued. A
      // read is issued whenever the RAM has a stored entry and the head is empty or being popped.
      reg  [COUNT_WIDTH-1:0] stored_reg;
      reg  [COUNT_WIDTH-1:0] stored_next;
      reg                    head_valid_reg;
      wire                   read;

      assign read = (stored_reg != {COUNT_WIDTH{1'b0}}) && (!head_valid_reg || m_ready);

      always @* begin
        stored_next = stored_reg;
        if (push && !read) begin
          stored_next = stored_reg + COUNT_ONE;
        end else if (read && !push) begin
          stored_next = stored_reg - COUNT_ONE;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          write_pointer_reg <= {POINTER_WIDTH{1'b0}};
          read_pointer_reg  <= {POINTER_WIDTH{1'b0}};
          stored_reg        <= {COUNT_WIDTH{1'b0}};
          head_valid_reg    <= 1'b0;
        end else begin
          if (push) begin
            write_pointer_reg <= (write_pointer_reg == LAST_ENTRY) ? {POINTER_WIDTH{1'b0}}
                                                                   : write_pointer_reg + POINTER_ONE;
          end
          if (read) begin
            read_pointer_reg <= (read_pointer_reg == LAST_ENTRY) ? {POINTER_WIDTH{1'b0}}
                                                                 : read_pointer_reg + POINTER_ONE;
          end
          stored_reg     <= stored_next;
          head_valid_reg <= read || (head_valid_reg && !m_ready);
        end
      end

      lmf_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk  (clk),
          .re   (read),
          .raddr(read_pointer_reg),
          .rdata(m_data),
          .we   (push),
          .waddr(write_pointer_reg),
          .wdata(s_data)
      );

      assign m_valid = head_valid_reg;

    end
  endgenerate

endmodule
