// One FIFO under random traffic, checked against a queue model.
module vtr_fifo_tb_lane #(
    parameter               WIDTH       = 16,
    parameter               DEPTH       = 8,
    parameter               ALMOST_FULL = DEPTH - 1,
    parameter     [8*8-1:0] STORAGE     = "AUTO",
    parameter               BYPASS      = 0,
    parameter int           LANE        = 0
) (
    input  logic        clk,
    input  logic        rst,
    input  int unsigned seed,
    input  int          phase,
    input  logic        phase_settled,
    output int          errors,
    output int          transfers
);

  localparam COUNT_WIDTH = $clog2(DEPTH + 1);

  // PHASES
  localparam int PHASE_RANDOM = 0;
  localparam int PHASE_STREAM = 1;
  localparam int PHASE_FILL = 2;
  localparam int PHASE_DRAIN = 3;

  logic                   s_valid;
  logic                   s_ready;
  logic [      WIDTH-1:0] s_data;
  logic                   m_valid;
  logic                   m_ready;
  logic [      WIDTH-1:0] m_data;
  logic [COUNT_WIDTH-1:0] count;
  logic                   almost_full;

  logic [      WIDTH-1:0] model       [$];
  logic [           31:0] rng;
  logic                   after_reset;
  logic                   seeded;

  vtr_fifo #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .ALMOST_FULL(ALMOST_FULL),
      .STORAGE    (STORAGE),
      .BYPASS     (BYPASS)
  ) u_dut (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (s_valid),
      .s_ready    (s_ready),
      .s_data     (s_data),
      .m_valid    (m_valid),
      .m_ready    (m_ready),
      .m_data     (m_data),
      .count      (count),
      .almost_full(almost_full)
  );

  function automatic logic [31:0] xorshift(input logic [31:0] x);
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    return x;
  endfunction

  function automatic logic [WIDTH-1:0] random_word(input logic [31:0] x);
    logic [WIDTH+31:0] word;
    word = '0;
    for (int i = 0; i < WIDTH; i += 32) begin
      x = xorshift(x);
      word[i+:32] = x;
    end
    return word[WIDTH-1:0];
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) begin
      $display("FAIL lane %0d: %s", LANE, what);
    end
  endtask

  initial begin
    errors    = 0;
    transfers = 0;
    s_valid   = 1'b0;
    m_ready   = 1'b0;
    s_data    = '0;
    seeded    = 1'b0;
  end

  always @(posedge clk) begin
    int valid_percent;
    int ready_percent;
    logic [31:0] draw;

    if (rst) begin
      if (!seeded) begin
        rng    = 32'h9e3779b9 ^ seed ^ (LANE * 32'h85ebca6b);
        seeded = 1'b1;
      end
      model.delete();
      s_valid     <= 1'b0;
      m_ready     <= 1'b0;
      after_reset <= 1'b1;
    end else begin
      after_reset <= 1'b0;

      // CHECK OUTPUTS
      if (32'(count) != model.size()) begin
        fail($sformatf("count %0d, model holds %0d", count, model.size()));
      end
      if (almost_full != (model.size() >= ALMOST_FULL)) begin
        fail($sformatf("almost_full %0d with %0d held", almost_full, model.size()));
      end
      if (!after_reset && s_ready != (model.size() < DEPTH)) begin
        fail($sformatf("s_ready %0d with %0d held", s_ready, model.size()));
      end
      if (phase == PHASE_STREAM && phase_settled && !(m_valid && m_ready && s_valid && s_ready)) begin
        fail("bubble in a full-rate stream");
      end
      if (m_valid && m_ready) begin
        if (model.size() == 0) begin
          fail("pop from an empty model");
        end else begin
          if (m_data !== model[0]) begin
            fail($sformatf("popped %h, expected %h", m_data, model[0]));
          end
          void'(model.pop_front());
        end
        transfers++;
      end
      if (s_valid && s_ready) begin
        model.push_back(s_data);
      end

      // DRIVE
      case (phase)
        PHASE_STREAM: begin
          valid_percent = 100;
          ready_percent = 100;
        end
        PHASE_FILL: begin
          valid_percent = 90;
          ready_percent = 10;
        end
        PHASE_DRAIN: begin
          valid_percent = 10;
          ready_percent = 90;
        end
        default: begin
          valid_percent = 50;
          ready_percent = 50;
        end
      endcase
      rng  = xorshift(rng);
      draw = rng;
      if (!s_valid || s_ready) begin
        s_valid <= (draw % 100) < valid_percent;
        s_data  <= random_word(draw);
      end
      rng = xorshift(rng);
      m_ready <= (rng % 100) < ready_percent;
    end
  end

endmodule
