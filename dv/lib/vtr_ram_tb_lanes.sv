// RAM wrapper lanes: a fill sweep, then random traffic against a shadow array.
module vtr_ram_1p_tb_lane #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    parameter int LANE = 0,
    parameter [8*24-1:0] MACRO = "AUTO"
) (
    input  logic        clk,
    input  logic        start,
    input  int unsigned seed,
    output int          errors,
    output int          reads,
    output logic        done
);

  localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int RANDOM_CYCLES = 6000;

  logic                  en;
  logic                  we;
  logic [ADDR_WIDTH-1:0] addr;
  logic [     WIDTH-1:0] wdata;
  logic [     WIDTH-1:0] rdata;

  logic [     WIDTH-1:0] model        [DEPTH];
  logic                  check_reg;
  logic [     WIDTH-1:0] expected_reg;
  logic [          31:0] rng;
  int                    step;

  vtr_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .MACRO(MACRO)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [31:0] xorshift(input logic [31:0] x);
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    return x;
  endfunction

  function automatic logic [WIDTH-1:0] random_word(inout logic [31:0] x);
    logic [WIDTH+31:0] word;
    word = '0;
    for (int i = 0; i < WIDTH; i += 32) begin
      x = xorshift(x);
      word[i+:32] = x;
    end
    return word[WIDTH-1:0];
  endfunction

  initial begin
    errors    = 0;
    reads     = 0;
    done      = 1'b0;
    step      = 0;
    en        = 1'b0;
    we        = 1'b0;
    addr      = '0;
    wdata     = '0;
    check_reg = 1'b0;
  end

  always @(posedge clk) begin
    if (!start) begin
      rng  = 32'h6a09e667 ^ seed ^ (LANE * 32'h9e3779b9);
      step = 0;
      en <= 1'b0;
    end else begin
      // CHECK
      if (check_reg) begin
        reads++;
        if (rdata !== expected_reg) begin
          errors++;
          if (errors <= 5) begin
            $display("FAIL 1p lane %0d: read %h, expected %h", LANE, rdata, expected_reg);
          end
        end
      end

      // DRIVE
      // The sweep writes every address so that every later read is checked.
      if (step < DEPTH) begin
        en    <= 1'b1;
        we    <= 1'b1;
        addr  <= ADDR_WIDTH'(step);
        wdata <= random_word(rng);
      end else if (step < DEPTH + RANDOM_CYCLES) begin
        int index;
        rng   = xorshift(rng);
        index = (rng[31:28] < 4) ? ((step % 8) % DEPTH) : ((rng >> 4) % DEPTH);
        rng   = xorshift(rng);
        en <= (rng % 100) < 80;
        we <= rng[20];
        addr <= ADDR_WIDTH'(index);
        wdata <= random_word(rng);
      end else begin
        en   <= 1'b0;
        done <= 1'b1;
      end
      step++;
    end
  end

  // MODEL
  always @(posedge clk) begin
    check_reg <= 1'b0;
    if (start && en) begin
      if (we) begin
        model[addr] <= wdata;
      end else begin
        check_reg    <= 1'b1;
        expected_reg <= model[addr];
      end
    end
  end

endmodule

module vtr_ram_1r1w_tb_lane #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    parameter int LANE = 0,
    parameter [8*24-1:0] MACRO = "AUTO"
) (
    input  logic        clk,
    input  logic        start,
    input  int unsigned seed,
    output int          errors,
    output int          reads,
    output int          collisions,
    output logic        done
);

  localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int RANDOM_CYCLES = 6000;

  logic                  we;
  logic [ADDR_WIDTH-1:0] waddr;
  logic [     WIDTH-1:0] wdata;
  logic                  re;
  logic [ADDR_WIDTH-1:0] raddr;
  logic [     WIDTH-1:0] rdata;

  logic [     WIDTH-1:0] model        [DEPTH];
  logic                  check_reg;
  logic [     WIDTH-1:0] expected_reg;
  logic [          31:0] rng;
  int                    step;

  vtr_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .MACRO(MACRO)
  ) u_dut (
      .clk  (clk),
      .rst  (!start),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata)
  );

  function automatic logic [31:0] xorshift(input logic [31:0] x);
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    return x;
  endfunction

  function automatic logic [WIDTH-1:0] random_word(inout logic [31:0] x);
    logic [WIDTH+31:0] word;
    word = '0;
    for (int i = 0; i < WIDTH; i += 32) begin
      x = xorshift(x);
      word[i+:32] = x;
    end
    return word[WIDTH-1:0];
  endfunction

  initial begin
    errors     = 0;
    reads      = 0;
    collisions = 0;
    done       = 1'b0;
    step       = 0;
    we         = 1'b0;
    re         = 1'b0;
    waddr      = '0;
    raddr      = '0;
    wdata      = '0;
    check_reg  = 1'b0;
  end

  always @(posedge clk) begin
    if (!start) begin
      rng  = 32'hbb67ae85 ^ seed ^ (LANE * 32'h9e3779b9);
      step = 0;
      we <= 1'b0;
      re <= 1'b0;
    end else begin
      // CHECK
      if (check_reg) begin
        reads++;
        if (rdata !== expected_reg) begin
          errors++;
          if (errors <= 5) begin
            $display("FAIL 1r1w lane %0d: read %h, expected %h", LANE, rdata, expected_reg);
          end
        end
      end

      // DRIVE
      // After the sweep, a quarter of the reads hit the address written in
      // the same cycle and must return the old data.
      if (step < DEPTH) begin
        we    <= 1'b1;
        waddr <= ADDR_WIDTH'(step);
        wdata <= random_word(rng);
        re    <= 1'b0;
      end else if (step < DEPTH + RANDOM_CYCLES) begin
        int write_index;
        int read_index;
        rng = xorshift(rng);
        write_index = (rng[31:28] < 4) ? ((step % 8) % DEPTH) : ((rng >> 4) % DEPTH);
        rng = xorshift(rng);
        read_index = (rng[31:30] == 0) ? write_index :
            (rng[29:28] == 0) ? (((step - 1) % 8) % DEPTH) : ((rng >> 4) % DEPTH);
        rng = xorshift(rng);
        we    <= (rng % 100) < 70;
        re    <= ((rng >> 8) % 100) < 70;
        waddr <= ADDR_WIDTH'(write_index);
        raddr <= ADDR_WIDTH'(read_index);
        wdata <= random_word(rng);
      end else begin
        we   <= 1'b0;
        re   <= 1'b0;
        done <= 1'b1;
      end
      if (re && we && waddr == raddr) begin
        collisions++;
      end
      step++;
    end
  end

  // MODEL
  // The read takes the model before this edge's write lands.
  always @(posedge clk) begin
    check_reg <= 1'b0;
    if (start) begin
      if (re) begin
        check_reg    <= 1'b1;
        expected_reg <= model[raddr];
      end
      if (we) begin
        model[waddr] <= wdata;
      end
    end
  end

endmodule
