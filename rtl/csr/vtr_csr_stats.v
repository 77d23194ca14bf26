// Statistics counters, lateness histograms and their read port.
`include "vtr_defs.vh"

module vtr_csr_stats (
    input wire clk,
    input wire rst,
    input wire clear,

    // INCREMENTS
    input wire [              1:0] drop_valid,      // two sources, each at most one a cycle
    input wire [2*`VTR_DROP_W-1:0] drop_cause,
    input wire [           45:0] inc,             // two bits per counter at 0x2100
    input wire                   tx_frame_valid,
    input wire [           15:0] tx_frame_bytes,
    input wire                   rx_frame_valid,
    input wire [           16:0] rx_frame_bytes,
    input wire                   doorbell_error,  // refused here
    input wire                   conn_error,      // event type 1 queued here
    input wire                   release_valid,
    input wire [           15:0] release_late,
    input wire                   port_valid,
    input wire [           31:0] port_late,

    // READ PORT, registered
    input  wire        rd_en,
    input  wire [11:0] rd_addr,         // offset in the statistics page
    output reg         rd_counter_reg,  // a 48-bit counter
    output reg  [23:0] rd_low_reg,
    output reg  [23:0] rd_high_reg,
    output reg         rd_carry_reg,
    output reg  [31:0] rd_word_reg      // any other address
);

  localparam DROPS = `VTR_DROP_CAUSES;
  localparam GENERAL = 23;
  localparam BINS = 16;
  localparam COUNTERS = DROPS + GENERAL + BINS;
  localparam GENERAL_BASE = DROPS;
  localparam BIN_BASE = DROPS + GENERAL;
  localparam FLAT_COUNT = 64;  // every 6-bit read index names an entry

  localparam TX_FRAMES = 0;
  localparam TX_BYTES = 1;
  localparam RX_FRAMES = 4;
  localparam RX_BYTES = 5;
  localparam DOORBELL_ERRORS = 21;
  localparam CONN_ERRORS = 22;

  // ==========================================================================
  // INPUT REGISTERS
  // ==========================================================================

  reg [              1:0] drop_valid_reg;
  reg [2*`VTR_DROP_W-1:0] drop_cause_reg;
  reg [           45:0] inc_reg;
  reg                   tx_valid_reg;
  reg [           15:0] tx_bytes_reg;
  reg                   rx_valid_reg;
  reg [           16:0] rx_bytes_reg;
  reg                   doorbell_error_reg;
  reg                   conn_error_reg;
  reg                   release_valid_reg;
  reg [           15:0] release_late_reg;
  reg                   port_valid_reg;
  reg [           31:0] port_late_reg;

  always @(posedge clk) begin
    if (rst) begin
      drop_valid_reg     <= 2'd0;
      inc_reg            <= 46'd0;
      tx_valid_reg       <= 1'b0;
      rx_valid_reg       <= 1'b0;
      doorbell_error_reg <= 1'b0;
      conn_error_reg     <= 1'b0;
      release_valid_reg  <= 1'b0;
      port_valid_reg     <= 1'b0;
    end else begin
      drop_valid_reg     <= drop_valid;
      inc_reg            <= inc;
      tx_valid_reg       <= tx_frame_valid;
      rx_valid_reg       <= rx_frame_valid;
      doorbell_error_reg <= doorbell_error;
      conn_error_reg     <= conn_error;
      release_valid_reg  <= release_valid;
      port_valid_reg     <= port_valid;
    end
    drop_cause_reg   <= drop_cause;
    tx_bytes_reg     <= tx_frame_bytes;
    rx_bytes_reg     <= rx_frame_bytes;
    release_late_reg <= release_late;
    port_late_reg    <= port_late;
  end

  // ==========================================================================
  // LATENESS BINS AND MAXIMUMS
  // ==========================================================================

  reg [2:0] release_bin;
  reg [2:0] port_bin;

  always @(*) begin
    if (release_late_reg == 16'd0) release_bin = 3'd0;
    else if (release_late_reg <= 16'd3) release_bin = 3'd1;
    else if (release_late_reg <= 16'd7) release_bin = 3'd2;
    else if (release_late_reg <= 16'd11) release_bin = 3'd3;
    else if (release_late_reg <= 16'd16) release_bin = 3'd4;
    else if (release_late_reg <= 16'd32) release_bin = 3'd5;
    else if (release_late_reg <= 16'd64) release_bin = 3'd6;
    else release_bin = 3'd7;

    if (port_late_reg <= 32'd15) port_bin = 3'd0;
    else if (port_late_reg <= 32'd63) port_bin = 3'd1;
    else if (port_late_reg <= 32'd255) port_bin = 3'd2;
    else if (port_late_reg <= 32'd1023) port_bin = 3'd3;
    else if (port_late_reg <= 32'd4095) port_bin = 3'd4;
    else if (port_late_reg <= 32'd16383) port_bin = 3'd5;
    else if (port_late_reg <= 32'd65535) port_bin = 3'd6;
    else port_bin = 3'd7;
  end

  reg        release_bin_valid_reg;
  reg [ 2:0] release_bin_reg;
  reg        port_bin_valid_reg;
  reg [ 2:0] port_bin_reg;
  reg [31:0] release_max_reg;
  reg [31:0] port_max_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      release_bin_valid_reg <= 1'b0;
      port_bin_valid_reg    <= 1'b0;
      release_max_reg       <= 32'd0;
      port_max_reg          <= 32'd0;
    end else begin
      release_bin_valid_reg <= release_valid_reg;
      port_bin_valid_reg    <= port_valid_reg;
      if (release_valid_reg && ({16'd0, release_late_reg} > release_max_reg)) begin
        release_max_reg <= {16'd0, release_late_reg};
      end
      if (port_valid_reg && (port_late_reg > port_max_reg)) begin
        port_max_reg <= port_late_reg;
      end
    end
    release_bin_reg <= release_bin;
    port_bin_reg    <= port_bin;
  end

  // ==========================================================================
  // COUNTERS
  // ==========================================================================

  wire [FLAT_COUNT*24-1:0] low_flat;
  wire [FLAT_COUNT*24-1:0] high_flat;
  wire [  FLAT_COUNT-1:0] carry_flat;

  assign low_flat[FLAT_COUNT*24-1:COUNTERS*24]  = {((FLAT_COUNT - COUNTERS) * 24) {1'b0}};
  assign high_flat[FLAT_COUNT*24-1:COUNTERS*24] = {((FLAT_COUNT - COUNTERS) * 24) {1'b0}};
  assign carry_flat[FLAT_COUNT-1:COUNTERS]      = {(FLAT_COUNT - COUNTERS) {1'b0}};

  genvar index;
  generate
    for (index = 0; index < DROPS; index = index + 1) begin : g_drop
      localparam [`VTR_DROP_W-1:0] CAUSE = index;
      wire first_hit = drop_valid_reg[0] && (drop_cause_reg[0+:`VTR_DROP_W] == CAUSE);
      wire second_hit = drop_valid_reg[1] && (drop_cause_reg[`VTR_DROP_W+:`VTR_DROP_W] == CAUSE);
      vtr_csr_counter #(
          .INC_W(2)
      ) u_counter (
          .clk       (clk),
          .rst       (rst),
          .clear     (clear),
          .inc       ({1'b0, first_hit} + {1'b0, second_hit}),
          .value_low (low_flat[24*index+:24]),
          .value_high(high_flat[24*index+:24]),
          .carry     (carry_flat[index])
      );
    end

    for (index = 0; index < GENERAL; index = index + 1) begin : g_general
      if (index == TX_BYTES) begin : g_tx_bytes
        vtr_csr_counter #(
            .INC_W(16)
        ) u_counter (
            .clk       (clk),
            .rst       (rst),
            .clear     (clear),
            .inc       (tx_valid_reg ? tx_bytes_reg : 16'd0),
            .value_low (low_flat[24*(GENERAL_BASE+index)+:24]),
            .value_high(high_flat[24*(GENERAL_BASE+index)+:24]),
            .carry     (carry_flat[GENERAL_BASE+index])
        );
      end else if (index == RX_BYTES) begin : g_rx_bytes
        vtr_csr_counter #(
            .INC_W(17)
        ) u_counter (
            .clk       (clk),
            .rst       (rst),
            .clear     (clear),
            .inc       (rx_valid_reg ? rx_bytes_reg : 17'd0),
            .value_low (low_flat[24*(GENERAL_BASE+index)+:24]),
            .value_high(high_flat[24*(GENERAL_BASE+index)+:24]),
            .carry     (carry_flat[GENERAL_BASE+index])
        );
      end else begin : g_events
        wire [2:0] amount;
        if (index == TX_FRAMES) begin : g_tx
          assign amount = {2'd0, tx_valid_reg};
        end else if (index == RX_FRAMES) begin : g_rx
          assign amount = {2'd0, rx_valid_reg};
        end else if (index == DOORBELL_ERRORS) begin : g_doorbell
          assign amount = {1'b0, inc_reg[2*index+:2]} + {2'd0, doorbell_error_reg};
        end else if (index == CONN_ERRORS) begin : g_conn
          assign amount = {1'b0, inc_reg[2*index+:2]} + {2'd0, conn_error_reg};
        end else begin : g_plain
          assign amount = {1'b0, inc_reg[2*index+:2]};
        end
        vtr_csr_counter #(
            .INC_W(3)
        ) u_counter (
            .clk       (clk),
            .rst       (rst),
            .clear     (clear),
            .inc       (amount),
            .value_low (low_flat[24*(GENERAL_BASE+index)+:24]),
            .value_high(high_flat[24*(GENERAL_BASE+index)+:24]),
            .carry     (carry_flat[GENERAL_BASE+index])
        );
      end
    end

    for (index = 0; index < BINS; index = index + 1) begin : g_bin
      localparam integer BIN_NUMBER = index % 8;
      localparam [2:0] BIN = BIN_NUMBER[2:0];
      wire hit;
      if (index < 8) begin : g_release
        assign hit = release_bin_valid_reg && (release_bin_reg == BIN);
      end else begin : g_port
        assign hit = port_bin_valid_reg && (port_bin_reg == BIN);
      end
      vtr_csr_counter #(
          .INC_W(1)
      ) u_counter (
          .clk       (clk),
          .rst       (rst),
          .clear     (clear),
          .inc       (hit),
          .value_low (low_flat[24*(BIN_BASE+index)+:24]),
          .value_high(high_flat[24*(BIN_BASE+index)+:24]),
          .carry     (carry_flat[BIN_BASE+index])
      );
    end
  endgenerate

  // ==========================================================================
  // READ PORT
  // ==========================================================================

  wire [1:0] rd_group = rd_addr[9:8];
  wire [4:0] rd_index = rd_addr[7:3];
  reg        rd_hit;
  reg  [5:0] rd_flat;

  always @(*) begin
    rd_hit  = 1'b0;
    rd_flat = 6'd0;
    if (rd_addr[11:10] == 2'd0) begin
      case (rd_group)
        2'd0: begin
          rd_hit  = ({2'd0, rd_index} < DROPS);
          rd_flat = {1'b0, rd_index};
        end
        2'd1: begin
          rd_hit  = ({2'd0, rd_index} < GENERAL);
          rd_flat = GENERAL_BASE + {1'b0, rd_index};
        end
        2'd2: begin
          rd_hit  = ({2'd0, rd_index} < BINS);
          rd_flat = BIN_BASE + {1'b0, rd_index};
        end
        default: begin
        end
      endcase
    end
    if (!rd_hit) begin
      rd_flat = 6'd0;
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      rd_counter_reg <= rd_hit;
      rd_low_reg     <= low_flat[24*rd_flat+:24];
      rd_high_reg    <= high_flat[24*rd_flat+:24];
      rd_carry_reg   <= carry_flat[rd_flat];
      rd_word_reg    <= 32'd0;
      if ((rd_addr[11:8] == 4'h2) && !rd_addr[2]) begin
        if (rd_index == 5'd16) begin
          rd_word_reg <= release_max_reg;
        end else if (rd_index == 5'd17) begin
          rd_word_reg <= port_max_reg;
        end
      end
    end
  end

endmodule
