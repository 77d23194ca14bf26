// CRC testbench: random frames checked against zlib's crc32 over DPI-C.
module vtr_crc32_512_tb;

  import "DPI-C" function int unsigned vtr_crc32_update(
    input int unsigned  crc,
    input byte unsigned data
  );

  localparam int BEAT_BYTES = 64;
  localparam int MAX_FRAME_BYTES = 9000;
  localparam int RANDOM_FRAMES = 700;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int LATENCY = 2;

  logic                      clk;
  logic                      rst;
  logic                      s_valid;
  logic                      s_first;
  logic                      s_last;
  logic        [      511:0] s_data;
  logic        [        5:0] s_start;
  logic        [        5:0] s_end;
  logic                      m_valid;
  logic        [       31:0] m_crc;
  logic        [       31:0] frame_crc;  // zlib's value, sent along with s_last

  int unsigned               seed;
  logic        [       31:0] rng;
  int                        errors;
  int                        frames_checked;
  int                        cycle;
  int unsigned               expected                                           [$];
  logic        [LATENCY-1:0] due;

  vtr_crc32_512 u_dut (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_first(s_first),
      .s_last (s_last),
      .s_data (s_data),
      .s_start(s_start),
      .s_end  (s_end),
      .m_valid(m_valid),
      .m_crc  (m_crc)
  );

  function automatic logic [31:0] xorshift(input logic [31:0] x);
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    return x;
  endfunction

  function automatic int unsigned draw(input int unsigned limit);
    rng = xorshift(rng);
    return rng % limit;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) begin
      $display("FAIL: %s", what);
    end
  endtask

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $display("FAIL: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
        $display("TEST FAILED");
        $finish;
      end
    end
  end

  // CHECK
  // A result is due exactly LATENCY edges after the last beat was taken, and
  // its zlib value is queued at that same edge.
  always @(posedge clk) begin
    if (rst) begin
      expected.delete();
      due <= '0;
    end else begin
      if (m_valid !== due[LATENCY-1]) begin
        fail($sformatf("m_valid %b at cycle %0d, expected %b", m_valid, cycle, due[LATENCY-1]));
      end
      if (m_valid) begin
        if (expected.size() == 0) begin
          fail("result with no frame outstanding");
        end else begin
          if (m_crc !== expected[0]) begin
            fail($sformatf("crc %08h, zlib gives %08h", m_crc, expected[0]));
          end
          void'(expected.pop_front());
          frames_checked++;
        end
      end
      if (s_valid && s_last) begin
        expected.push_back(frame_crc);
      end
      due <= {due[LATENCY-2:0], s_valid && s_last};
    end
  end

  // DRIVE
  // Bytes outside the covered range are random, and s_start and s_end are
  // random on beats where they must be ignored. A frame can be cut short by
  // a reset, in which case its result is never expected.
  task automatic send_frame(input int length, input int offset, input int gap_percent,
                            input int reset_after_beats);
    int unsigned crc;
    int position;
    int beat;
    crc      = 0;
    position = 0;
    beat     = 0;
    while (position < length) begin
      logic [511:0] data;
      logic first;
      logic last;
      int low;
      int high;
      first = (beat == 0);
      low   = first ? offset : 0;
      high  = low;
      for (int b = 0; b < BEAT_BYTES; b++) begin
        byte unsigned value;
        value = byte'(draw(256));
        if (b >= low && position < length) begin
          crc = vtr_crc32_update(crc, value);
          position++;
          high = b;
        end
        data[b*8+:8] = value;
      end
      last = (position >= length);
      s_valid <= 1'b1;
      frame_crc <= crc;
      s_first <= first;
      s_last <= last;
      s_data <= data;
      s_start <= first ? 6'(low) : 6'(draw(64));
      s_end <= last ? 6'(high) : 6'(draw(64));
      @(posedge clk);
      beat++;
      if (reset_after_beats > 0 && beat == reset_after_beats && !last) begin
        s_valid <= 1'b0;
        rst     <= 1'b1;
        repeat (1 + draw(3)) @(posedge clk);
        rst <= 1'b0;
        return;
      end
      while (draw(
          100
      ) < gap_percent) begin
        s_valid <= 1'b0;
        s_first <= 1'(draw(2));
        s_last  <= 1'(draw(2));
        @(posedge clk);
      end
    end
  endtask

  function automatic int random_length();
    int pick;
    pick = draw(10);
    if (pick < 3) return 1 + draw(BEAT_BYTES);
    if (pick < 6) return 1 + draw(512);
    return 1 + draw(MAX_FRAME_BYTES);
  endfunction

  function automatic int random_offset();
    int pick;
    pick = draw(8);
    if (pick == 0) return 42;
    if (pick == 1) return 62;
    return draw(BEAT_BYTES);
  endfunction

  // SEQUENCE
  initial begin
    static int lengths[] = '{1, 2, 3, 4, 5, 63, 64, 65, 127, 128, 129, 4096, 9000};
    static int offsets[] = '{0, 1, 42, 62, 63};
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    $display("vtr_crc32_512_tb seed %0d", seed);
    rng            = 32'hcbf43926 ^ seed;
    errors         = 0;
    frames_checked = 0;
    s_valid        = 1'b0;
    s_first        = 1'b0;
    s_last         = 1'b0;
    s_data         = '0;
    s_start        = '0;
    s_end          = '0;
    frame_crc      = '0;
    rst            = 1'b1;

    // zlib's check value for "123456789"
    begin
      int unsigned  check;
      static string digits = "123456789";
      check = 0;
      for (int i = 0; i < digits.len(); i++) begin
        check = vtr_crc32_update(check, digits[i]);
      end
      if (check != 32'hcbf43926) begin
        fail($sformatf("DPI crc32 of 123456789 is %08h", check));
      end
    end

    repeat (4) @(posedge clk);
    rst <= 1'b0;

    // Edge lengths at edge offsets, back to back
    foreach (lengths[l]) begin
      foreach (offsets[o]) begin
        send_frame(lengths[l], offsets[o], 0, 0);
      end
    end

    // Random frames, back to back and then with gaps
    for (int f = 0; f < RANDOM_FRAMES; f++) begin
      send_frame(random_length(), random_offset(), (f < RANDOM_FRAMES / 2) ? 0 : 20, 0);
    end

    // Resets in mid-frame, each followed by a frame in the first cycle out
    for (int r = 0; r < 4; r++) begin
      send_frame(600 + draw(3000), random_offset(), 0, 2 + draw(8));
      send_frame(random_length(), random_offset(), 0, 0);
    end

    // Short frames only, so that every beat is both first and last
    for (int f = 0; f < 300; f++) begin
      send_frame(1 + draw(BEAT_BYTES / 2), draw(BEAT_BYTES / 2), 0, 0);
    end

    s_valid <= 1'b0;
    repeat (LATENCY + 2) @(posedge clk);

    // VERDICT
    $display("%0d frames checked, %0d errors", frames_checked, errors);
    if (expected.size() != 0) begin
      fail($sformatf("%0d results never came", expected.size()));
    end
    if (frames_checked < RANDOM_FRAMES) begin
      fail($sformatf("only %0d frames checked", frames_checked));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
