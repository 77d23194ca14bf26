// One direction of the link model: MAC transmit port in, MAC receive port out.
module vtr_link_lane #(
    parameter int SALT = 1
) (
    input logic clk,
    input logic rst_tx,  // reset of the sending instance and its MAC port
    input logic rst_rx,  // reset of the receiving instance and its MAC port

    input  logic [511:0] s_axis_tdata,
    input  logic [ 63:0] s_axis_tkeep,
    input  logic         s_axis_tlast,
    input  logic         s_axis_tvalid,
    output logic         s_axis_tready,

    output logic [511:0] m_axis_tdata,
    output logic [ 63:0] m_axis_tkeep,
    output logic         m_axis_tlast,
    output logic         m_axis_tuser,
    output logic         m_axis_tvalid,
    input  logic         m_axis_tready
);
  import vtr_dv_pkg::*;

  localparam int MIN_FRAME = 94;

  // ==========================================================================
  // SETTINGS
  // ==========================================================================

  int delay = 100;  // cycles from the last beat taken to the first beat offered
  int jitter = 0;
  int loss_ppm = 0;
  int duplicate_ppm = 0;
  int reorder_ppm = 0;
  int reorder_delay = 400;  // extra cycles given to a reordered frame
  int flip_ppm = 0;
  int ecn_ppm = 0;
  int tx_ready_percent = 100;  // MAC backpressure on the sending port
  int rx_valid_percent = 100;  // gaps between beats on the receiving port
  bit cut = 0;  // drop everything, as a pulled cable
  bit capture = 0;
  int capture_file = 0;  // open file for captured frames, one hex line each
  bit check_tx_format = 1;  // the sending port must follow the transmit stream rules

  // Targeted impairments for directed tests
  localparam int RULE_DROP = 0;
  localparam int RULE_DELAY = 1;
  typedef struct {
    bit        any_opcode;
    bit [7:0]  opcode;
    bit        any_conn;
    bit [23:0] dconn;
    bit        any_psn;
    bit [23:0] psn;
    int        action;
    int        extra;
    int        count;
  } rule_t;
  rule_t rules[$];

  // ==========================================================================
  // STATE AND COUNTERS
  // ==========================================================================

  vtr_rng rng;
  longint cycle;
  vtr_frame collecting;
  bit in_frame;
  vtr_frame captured[$];  // every frame taken from the sending port
  vtr_frame pending[$];  // frames in the network
  longint due[$];
  vtr_frame delivering;
  int delivering_beat;
  int serial_in;
  int last_serial_out;

  int frames_in;
  int frames_out;
  longint first_out;  // cycle of the first beat taken on the receiving port
  longint last_out;  // cycle of the last beat taken
  int lost;
  int duplicated;
  int reordered;
  int flipped;
  int marked;
  int rule_drops;
  int rule_delays;
  int injected;
  int cut_frames;  // frames cut short by a reset of either side
  int stream_errors;

  initial begin
    rng = new(plusarg_seed(), 64'(SALT) + 64'h11E);
    in_frame = 0;
    last_serial_out = -1;
  end

  // ==========================================================================
  // TASKS FOR THE BENCH
  // ==========================================================================

  function automatic void add_rule(bit [7:0] opcode, bit any_opcode, bit [23:0] dconn, bit any_conn,
                                   bit [23:0] psn, bit any_psn, int action, int extra, int count);
    rule_t rule;
    rule.opcode = opcode;
    rule.any_opcode = any_opcode;
    rule.dconn = dconn;
    rule.any_conn = any_conn;
    rule.psn = psn;
    rule.any_psn = any_psn;
    rule.action = action;
    rule.extra = extra;
    rule.count = count;
    rules.push_back(rule);
  endfunction

  function automatic void drop_packet(bit [7:0] opcode, bit [23:0] dconn, bit [23:0] psn,
                                      int count);
    add_rule(opcode, 0, dconn, 0, psn, 0, RULE_DROP, 0, count);
  endfunction

  function automatic void delay_packet(bit [7:0] opcode, bit [23:0] dconn, bit [23:0] psn,
                                       int extra, int count);
    add_rule(opcode, 0, dconn, 0, psn, 0, RULE_DELAY, extra, count);
  endfunction

  function automatic void delay_opcode(bit [7:0] opcode, int extra, int count);
    add_rule(opcode, 0, 24'h0, 1, 24'h0, 1, RULE_DELAY, extra, count);
  endfunction

  function automatic void clear_rules();
    rules.delete();
  endfunction

  function automatic void set_impairments(int loss, int duplicate, int reorder, int flip, int ecn);
    loss_ppm = loss;
    duplicate_ppm = duplicate;
    reorder_ppm = reorder;
    flip_ppm = flip;
    ecn_ppm = ecn;
  endfunction

  // Puts a frame straight onto the receiving port, past every impairment
  function automatic void inject(vtr_frame frame);
    vtr_frame copy;
    copy = frame.copy();
    copy.serial = serial_in++;
    schedule(copy, cycle);
    injected++;
  endfunction

  function automatic bit idle();
    return pending.size() == 0 && delivering == null && !in_frame;
  endfunction

  // ==========================================================================
  // IMPAIRMENTS
  // ==========================================================================

  function automatic void schedule(vtr_frame frame, longint when);
    pending.push_back(frame);
    due.push_back(when);
  endfunction

  function automatic bit rule_matches(rule_t rule, vtr_frame frame);
    int th;
    if (frame.get16(12) == ETHERTYPE_IPV4) th = TH_OFS4;
    else if (frame.get16(12) == ETHERTYPE_IPV6) th = TH_OFS6;
    else return 0;
    if (frame.size() < th + TH_BYTES) return 0;
    if (!rule.any_opcode && frame.get8(th) != rule.opcode) return 0;
    if (!rule.any_conn && frame.get24(th + 5) != rule.dconn) return 0;
    if (!rule.any_psn && frame.get24(th + 9) != rule.psn) return 0;
    return 1;
  endfunction

  function automatic void flip_bit(vtr_frame frame);
    int first;
    int bit_index;
    bit [7:0] value;
    first = 0;
    if (frame.get16(12) == ETHERTYPE_IPV4) first = TH_OFS4;
    else if (frame.get16(12) == ETHERTYPE_IPV6) first = TH_OFS6;
    if (first >= frame.size()) first = 0;
    bit_index = rng.range(first * 8, frame.size() * 8 - 1);
    value = frame.get8(bit_index / 8);
    value[bit_index%8] = ~value[bit_index%8];
    frame.put8(bit_index / 8, value);
  endfunction

  function automatic void into_network(vtr_frame frame);
    longint when;
    when = cycle + 64'(delay) + 64'(rng.below(unsigned'(jitter + 1)));
    if (cut) begin
      lost++;
      return;
    end
    foreach (rules[index]) begin
      if (rules[index].count != 0 && rule_matches(rules[index], frame)) begin
        rules[index].count--;
        if (rules[index].action == RULE_DROP) begin
          rule_drops++;
          return;
        end
        when += 64'(rules[index].extra);
        rule_delays++;
        break;
      end
    end
    if (rng.ppm(unsigned'(loss_ppm))) begin
      lost++;
      return;
    end
    if (rng.ppm(unsigned'(reorder_ppm))) when += 64'(rng.range(reorder_delay / 2, reorder_delay));
    if (rng.ppm(unsigned'(ecn_ppm)) && mark_ce(frame)) marked++;
    if (rng.ppm(unsigned'(duplicate_ppm))) begin
      vtr_frame copy;
      copy = frame.copy();
      schedule(copy, when + 64'(rng.range(1, reorder_delay)));
      duplicated++;
    end
    if (rng.ppm(unsigned'(flip_ppm))) begin
      flip_bit(frame);
      flipped++;
    end
    schedule(frame, when);
  endfunction

  // ==========================================================================
  // SENDING PORT
  // ==========================================================================

  function automatic void stream_error(string message);
    stream_errors++;
    if (check_tx_format) $error("%m: transmit stream: %s", message);
  endfunction

  function automatic void take_beat();
    int count;
    if (collecting == null) collecting = new();
    count = 0;
    for (int lane = 0; lane < 64; lane++) if (s_axis_tkeep[lane]) count++;
    if (!s_axis_tlast && s_axis_tkeep != '1)
      stream_error("tkeep is not all ones before the last beat");
    if (s_axis_tlast && (count == 0 || s_axis_tkeep != (64'hFFFF_FFFF_FFFF_FFFF >> (64 - count))))
      stream_error($sformatf("last tkeep %h is not contiguous from byte 0", s_axis_tkeep));
    for (int lane = 0; lane < 64; lane++)
    if (s_axis_tkeep[lane]) collecting.data.push_back(s_axis_tdata[8*lane+:8]);
    in_frame = !s_axis_tlast;
    if (s_axis_tlast) begin
      vtr_frame frame;
      frame = collecting;
      collecting = null;
      frame.cycle = cycle;
      frame.serial = serial_in++;
      frames_in++;
      if (frame.size() < MIN_FRAME || frame.size() > MAX_FRAME)
        stream_error($sformatf(
                     "frame of %0d bytes is outside %0d to %0d", frame.size(), MIN_FRAME, MAX_FRAME
                     ));
      if (capture) captured.push_back(frame.copy());
      if (capture_file != 0) $fdisplay(capture_file, "%0d %s", cycle, frame.hex());
      into_network(frame);
    end
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (rst_tx) begin
      if (collecting != null) cut_frames++;
      collecting = null;
      in_frame   = 0;
      s_axis_tready <= 1'b0;
    end else begin
      if (in_frame && !s_axis_tvalid) stream_error("tvalid dropped inside a frame");
      if (s_axis_tvalid && s_axis_tready) take_beat();
      s_axis_tready <= rng.percent(unsigned'(tx_ready_percent));
    end
  end

  // ==========================================================================
  // RECEIVING PORT
  // ==========================================================================

  function automatic int next_due();
    int best;
    best = -1;
    foreach (pending[index]) begin
      if (due[index] > cycle) continue;
      if (best < 0 || due[index] < due[best] || (due[index] == due[best] && pending[index].serial < pending[best].serial))
        best = index;
    end
    return best;
  endfunction

  function automatic void offer_beat();
    bit [511:0] data;
    bit [ 63:0] keep;
    int         first;
    int         count;
    if (delivering == null) begin
      int index;
      index = next_due();
      if (index < 0) begin
        m_axis_tvalid <= 1'b0;
        return;
      end
      delivering = pending[index];
      pending.delete(index);
      due.delete(index);
      delivering_beat = 0;
      if (delivering.serial < last_serial_out) reordered++;
      else last_serial_out = delivering.serial;
    end
    if (!rng.percent(unsigned'(rx_valid_percent))) begin
      m_axis_tvalid <= 1'b0;
      return;
    end
    first = delivering_beat * 64;
    count = delivering.size() - first;
    if (count > 64) count = 64;
    data = '0;
    keep = '0;
    for (int lane = 0; lane < count; lane++) begin
      data[8*lane+:8] = delivering.data[first+lane];
      keep[lane] = 1'b1;
    end
    m_axis_tvalid <= 1'b1;
    m_axis_tdata  <= data;
    m_axis_tkeep  <= keep;
    m_axis_tlast  <= first + 64 >= delivering.size();
    m_axis_tuser  <= first + 64 >= delivering.size() && delivering.mac_error;
  endfunction

  always @(posedge clk) begin
    if (rst_rx) begin
      if (delivering != null && delivering_beat != 0) cut_frames++;
      else if (delivering != null) schedule(delivering, cycle);
      delivering = null;
      m_axis_tvalid <= 1'b0;
      m_axis_tlast  <= 1'b0;
      m_axis_tuser  <= 1'b0;
    end else begin
      if (m_axis_tvalid && m_axis_tready) begin
        if (frames_out == 0 && delivering_beat == 0) first_out = cycle;
        last_out = cycle;
        delivering_beat++;
        if (m_axis_tlast) begin
          delivering = null;
          frames_out++;
        end
      end
      if (!m_axis_tvalid || m_axis_tready) offer_beat();
    end
  end

  a_stable_tx :
  assert property (@(posedge clk) disable iff (rst_tx) s_axis_tvalid && !s_axis_tready |=> $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tkeep
  ) && $stable(
      s_axis_tlast
  ))
  else $error("%m: transmit beat changed before tready");

endmodule
