// Synchronous valid/ready FIFO held in flops or in a 1R1W RAM.
module vtr_fifo #(
    parameter WIDTH = 32,
    parameter DEPTH = 16,  // power of two, 2 or more
    parameter ALMOST_FULL = DEPTH - 1,  // almost_full when count >= this
    parameter [8*4-1:0] STORAGE = "AUTO",  // AUTO, FLOP or RAM
    parameter BYPASS = 0,  // RAM storage: entries skip an empty RAM
    parameter ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1,  // derived
    parameter COUNT_WIDTH = $clog2(DEPTH + 1)  // derived
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   s_valid,
    output wire                   s_ready,
    input  wire [      WIDTH-1:0] s_data,
    output wire                   m_valid,
    input  wire                   m_ready,
    output wire [      WIDTH-1:0] m_data,
    output wire [COUNT_WIDTH-1:0] count,
    output wire                   almost_full
);

  localparam FLOP_LIMIT_BITS = 4096;
  localparam [COUNT_WIDTH-1:0] FULL_COUNT = DEPTH[COUNT_WIDTH-1:0];
  localparam [COUNT_WIDTH-1:0] ALMOST_FULL_COUNT = ALMOST_FULL[COUNT_WIDTH-1:0];
  localparam USE_RAM = (STORAGE == "RAM") ||
      ((STORAGE == "AUTO") && (DEPTH * WIDTH > FLOP_LIMIT_BITS));

  wire                   push;
  wire                   pop;

  reg  [ ADDR_WIDTH-1:0] wr_ptr_reg;
  reg  [ ADDR_WIDTH-1:0] rd_ptr_reg;
  reg  [COUNT_WIDTH-1:0] count_reg;
  reg  [COUNT_WIDTH-1:0] count_next;
  reg                    s_ready_reg;
  reg                    almost_full_reg;

  assign push        = s_valid && s_ready_reg;
  assign pop         = m_valid && m_ready;
  assign s_ready     = s_ready_reg;
  assign count       = count_reg;
  assign almost_full = almost_full_reg;

  // OCCUPANCY
  always @* begin
    count_next = count_reg;
    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  // Ready is held low through reset so nothing is taken while the pointers
  // are being cleared.
  always @(posedge clk) begin
    if (rst) begin
      count_reg       <= {COUNT_WIDTH{1'b0}};
      s_ready_reg     <= 1'b0;
      almost_full_reg <= 1'b0;
    end else begin
      count_reg       <= count_next;
      s_ready_reg     <= (count_next != FULL_COUNT);
      almost_full_reg <= (count_next >= ALMOST_FULL_COUNT);
    end
  end

  generate
    if (!USE_RAM) begin : g_flop

      // FLOP STORAGE
      reg [WIDTH-1:0] mem         [0:DEPTH-1];
      reg             m_valid_reg;

      assign m_valid = m_valid_reg;
      assign m_data  = mem[rd_ptr_reg];

      always @(posedge clk) begin
        if (push) begin
          mem[wr_ptr_reg] <= s_data;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          wr_ptr_reg  <= {ADDR_WIDTH{1'b0}};
          rd_ptr_reg  <= {ADDR_WIDTH{1'b0}};
          m_valid_reg <= 1'b0;
        end else begin
          if (push) begin
            wr_ptr_reg <= wr_ptr_reg + 1'b1;
          end
          if (pop) begin
            rd_ptr_reg <= rd_ptr_reg + 1'b1;
          end
          m_valid_reg <= (count_next != {COUNT_WIDTH{1'b0}});
        end
      end

    end else begin : g_ram

      // RAM STORAGE
      // Entries wait in the RAM and are prefetched into a two-entry output
      // buffer, so m_data comes from a flop and a read is issued each cycle
      // while the consumer keeps up. An entry is readable in the cycle after
      // its write, which keeps reads clear of the same-cycle write hazard.
      // With BYPASS an entry that finds the RAM empty and a free place in the
      // buffer is written there directly. The head is then valid in the cycle
      // after its push, as in the flop build, instead of two cycles later.
      wire                   ram_read;
      wire                   ram_write;
      wire                   bypass;
      wire [      WIDTH-1:0] ram_rdata;
      reg  [COUNT_WIDTH-1:0] ram_count_reg;
      reg  [COUNT_WIDTH-1:0] ram_count_next;
      reg                    inflight_reg;
      reg  [            1:0] out_count_reg;
      reg  [            1:0] out_count_next;
      reg  [            1:0] out_level;
      reg  [            1:0] out_filled;
      reg  [      WIDTH-1:0] out0_reg;
      reg  [      WIDTH-1:0] out0_next;
      reg  [      WIDTH-1:0] out1_reg;
      reg  [      WIDTH-1:0] out1_next;

      assign m_valid = (out_count_reg != 2'd0);
      assign m_data = out0_reg;
      assign ram_read = (ram_count_reg != {COUNT_WIDTH{1'b0}}) &&
          (((out_count_reg + {1'b0, inflight_reg}) != 2'd2) || pop);
      assign bypass = (BYPASS != 0) && push && (ram_count_reg == {COUNT_WIDTH{1'b0}}) &&
          (out_filled != 2'd2);
      assign ram_write = push && !bypass;

      vtr_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk  (clk),
          .rst  (rst),
          .we   (ram_write),
          .waddr(wr_ptr_reg),
          .wdata(s_data),
          .re   (ram_read),
          .raddr(rd_ptr_reg),
          .rdata(ram_rdata)
      );

      // OUTPUT BUFFER
      always @* begin
        out_level      = out_count_reg - {1'b0, pop};
        out_filled     = out_level + {1'b0, inflight_reg};
        out_count_next = out_filled + {1'b0, bypass};
        out0_next      = out0_reg;
        out1_next      = out1_reg;
        if (pop) begin
          out0_next = out1_reg;
        end
        if (inflight_reg) begin
          if (out_level == 2'd0) begin
            out0_next = ram_rdata;
          end else begin
            out1_next = ram_rdata;
          end
        end
        if (bypass) begin
          if (out_filled == 2'd0) begin
            out0_next = s_data;
          end else begin
            out1_next = s_data;
          end
        end
      end

      always @* begin
        ram_count_next = ram_count_reg;
        if (ram_write && !ram_read) begin
          ram_count_next = ram_count_reg + 1'b1;
        end else if (ram_read && !ram_write) begin
          ram_count_next = ram_count_reg - 1'b1;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          wr_ptr_reg    <= {ADDR_WIDTH{1'b0}};
          rd_ptr_reg    <= {ADDR_WIDTH{1'b0}};
          ram_count_reg <= {COUNT_WIDTH{1'b0}};
          inflight_reg  <= 1'b0;
          out_count_reg <= 2'd0;
        end else begin
          if (ram_write) begin
            wr_ptr_reg <= wr_ptr_reg + 1'b1;
          end
          if (ram_read) begin
            rd_ptr_reg <= rd_ptr_reg + 1'b1;
          end
          ram_count_reg <= ram_count_next;
          inflight_reg  <= ram_read;
          out_count_reg <= out_count_next;
        end
        out0_reg <= out0_next;
        out1_reg <= out1_next;
      end

    end
  endgenerate

endmodule
