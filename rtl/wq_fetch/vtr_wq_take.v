// Take pipeline of the work-queue fetch: per-connection work lists, binding and builder lookups.
`include "vtr_defs.vh"

module vtr_wq_take #(
    parameter CONN_COUNT = `VTR_CONN_MAX,
    parameter SEND_SLOTS = `VTR_SEND_DESC_COUNT,            // power of two
    parameter READ_SLOTS = `VTR_READ_WORK_COUNT,            // power of two, at most SEND_SLOTS
    parameter CONN_W     = $clog2(CONN_COUNT),              // derived
    parameter SEND_W     = $clog2(SEND_SLOTS),              // derived
    parameter READ_W     = $clog2(READ_SLOTS),              // derived
    parameter PTR_W      = $clog2(SEND_SLOTS + READ_SLOTS)  // derived
) (
    input wire clk,
    input wire rst,
    input wire init_done,

    // Reset sweep
    input wire              clear_valid,
    input wire [CONN_W-1:0] clear_conn,

    // Builder lookups, answered in order
    input  wire                      s_look_valid,
    output wire                      s_look_ready,
    input  wire [        CONN_W-1:0] s_look_conn,
    input  wire [    `VTR_GEN_W-1:0] s_look_gen,
    input  wire [`VTR_MSG_SEQ_W-1:0] s_look_seq,
    input  wire                      s_look_take,
    input  wire [    `VTR_PSN_W-1:0] s_look_first_psn,
    input  wire [`VTR_MSG_SEQ_W-1:0] s_look_send_seq,
    input  wire [`VTR_MSG_SEQ_W-1:0] s_look_read_seq,
    output wire                      m_look_valid,
    input  wire                      m_look_ready,
    output wire                      m_look_hit,
    output wire                      m_look_read_response,
    output wire [               7:0] m_look_opcode,
    output wire [    `VTR_LEN_W-1:0] m_look_length,
    output wire [   `VTR_ADDR_W-1:0] m_look_laddr,
    output wire [    `VTR_KEY_W-1:0] m_look_lkey,
    output wire [   `VTR_ADDR_W-1:0] m_look_raddr,
    output wire [    `VTR_KEY_W-1:0] m_look_rkey,
    output wire [`VTR_MSG_SEQ_W-1:0] m_look_msg_id,
    output wire [    `VTR_PSN_W-1:0] m_look_first_psn,

    // Read work activations
    input  wire                  s_act_valid,
    output wire                  s_act_ready,
    input  wire [    CONN_W-1:0] s_act_conn,
    input  wire [`VTR_GEN_W-1:0] s_act_gen,
    input  wire [    READ_W-1:0] s_act_slot,
    output wire                  m_free_valid,  // slot of a stale activation
    input  wire                  m_free_ready,
    output wire [    READ_W-1:0] m_free_slot,

    // Engine operations, answered for create, hold and pops
    input  wire                      s_eng_valid,
    output wire                      s_eng_ready,
    input  wire [`VTR_TAKE_OP_W-1:0] s_eng_op,
    input  wire [        CONN_W-1:0] s_eng_conn,
    input  wire [    `VTR_GEN_W-1:0] s_eng_gen,
    input  wire [        SEND_W-1:0] s_eng_slot,
    input  wire [  `VTR_SDESC_W-1:0] s_eng_desc,
    output reg                       m_eng_valid,
    output reg                       m_eng_empty,
    output reg  [        SEND_W-1:0] m_eng_slot,
    output reg  [`VTR_MSG_SEQ_W-1:0] m_eng_bind,
    output reg                       m_eng_named,     // a malformed descriptor was bound
    output reg  [`VTR_MSG_SEQ_W-1:0] m_eng_named_seq,

    // Connections the engine is taking to error or closing, whose lookups
    // miss, and connections it is retiring, whose lookups wait
    input wire              hold_accept,
    input wire [CONN_W-1:0] hold_accept_conn,
    input wire              hold_engine,
    input wire [CONN_W-1:0] hold_engine_conn,
    input wire              wait_accept,
    input wire [CONN_W-1:0] wait_accept_conn,
    input wire              wait_engine,

    // Message map, which takes this pipeline's operation whenever it asks
    input  wire                      map_wait,     // the engine has an operation waiting
    output wire                      m_map_valid,
    output wire [               1:0] m_map_code,
    output wire [        CONN_W-1:0] m_map_conn,
    output wire [    `VTR_GEN_W-1:0] m_map_gen,
    output wire [`VTR_MSG_SEQ_W-1:0] m_map_key,
    output wire [         PTR_W-1:0] m_map_ptr,
    output wire                      m_map_flag,
    input  wire                      s_map_hit,
    input  wire                      s_map_full,
    input  wire [         PTR_W-1:0] s_map_ptr,

    // Read store
    output wire                    m_read_re,
    output wire [      READ_W-1:0] m_read_addr,
    input  wire [`VTR_RWORK_W-1:0] s_read_data,

    // Wake-ups
    output reg                   m_wake_valid,
    output reg [     CONN_W-1:0] m_wake_conn,
    output reg [`VTR_WAKE_W-1:0] m_wake_cause,

    // Malformed descriptors bound, to the engine and to the error output
    output wire                  m_fault_valid,
    input  wire                  m_fault_ready,
    output wire [    CONN_W-1:0] m_fault_conn,
    output wire [`VTR_GEN_W-1:0] m_fault_gen,
    output wire                  m_report_valid,
    input  wire                  m_report_ready,
    output wire [    CONN_W-1:0] m_report_conn,
    output wire [`VTR_GEN_W-1:0] m_report_gen,

    // Bind sequence, read by the engine one cycle after the request
    input  wire                      s_bind_read,
    input  wire [        CONN_W-1:0] s_bind_conn,
    output wire [`VTR_MSG_SEQ_W-1:0] m_bind
);

  // ==========================================================================
  // CONSTANTS
  // ==========================================================================

  localparam SEQ_W = `VTR_MSG_SEQ_W;
  localparam CLASS_W = `VTR_SCLASS_W;
  localparam MAP_FIND = 2'd0;
  localparam MAP_INSERT = 2'd1;

  // Take state word
  localparam T_VALID = 0;
  localparam T_ERROR = 1;
  localparam T_GEN = 2;
  localparam T_SEND_VALID = T_GEN + `VTR_GEN_W;
  localparam T_SEND_HEAD = T_SEND_VALID + 1;
  localparam T_SEND_TAIL = T_SEND_HEAD + SEND_W;
  localparam T_SEND_CLASS = T_SEND_TAIL + SEND_W;  // class of the head
  localparam T_ACT_VALID = T_SEND_CLASS + CLASS_W;
  localparam T_ACT_HEAD = T_ACT_VALID + 1;
  localparam T_ACT_TAIL = T_ACT_HEAD + READ_W;
  localparam T_BIND = T_ACT_TAIL + READ_W;
  localparam T_LAST_READ = T_BIND + SEQ_W;
  localparam T_NAMED = T_LAST_READ + 1;
  localparam T_NAMED_SEQ = T_NAMED + 1;
  localparam TS_W = T_NAMED_SEQ + SEQ_W;

  // Descriptor body word
  localparam B_OPCODE = 0;
  localparam B_LENGTH = 8;
  localparam B_LADDR = 40;
  localparam B_LKEY = 104;
  localparam B_RKEY = 136;
  localparam B_RADDR = 168;
  localparam BODY_W = 232;

  // Binding word
  localparam BIND_W = SEQ_W + `VTR_PSN_W;

  // Answers
  localparam ANSWER_W = 2 + 8 + `VTR_LEN_W + 2 * `VTR_ADDR_W + 2 * `VTR_KEY_W + SEQ_W + `VTR_PSN_W;
  localparam ANSWER_DEPTH = 8;
  localparam ANSWER_COUNT_W = $clog2(ANSWER_DEPTH + 1);
  localparam FAULT_DEPTH = 8;
  localparam FAULT_COUNT_W = $clog2(FAULT_DEPTH + 1);

  // ==========================================================================
  // STAGE REGISTERS
  // ==========================================================================

  // B: state read, choice and map operation
  reg                       b_valid;
  reg                       b_engine;
  reg  [`VTR_TAKE_OP_W-1:0] b_op;
  reg  [        CONN_W-1:0] b_conn;
  reg  [    `VTR_GEN_W-1:0] b_gen;
  reg  [         SEQ_W-1:0] b_seq;
  reg                       b_take;
  reg                       b_dead;  // held by the engine
  reg  [    `VTR_PSN_W-1:0] b_first_psn;
  reg  [         SEQ_W-1:0] b_send_seq;
  reg  [         SEQ_W-1:0] b_read_seq;
  reg  [        SEND_W-1:0] b_slot;
  reg  [       CLASS_W-1:0] b_class;

  // C: list links read
  reg                       c_valid;
  reg                       c_engine;
  reg  [`VTR_TAKE_OP_W-1:0] c_op;
  reg  [        CONN_W-1:0] c_conn;
  reg  [    `VTR_GEN_W-1:0] c_gen;
  reg  [         SEQ_W-1:0] c_seq;
  reg                       c_live;
  reg                       c_insert;
  reg                       c_stalled;
  reg                       c_pick_act;
  reg  [    `VTR_PSN_W-1:0] c_first_psn;
  reg  [         SEQ_W-1:0] c_send_seq;
  reg  [         SEQ_W-1:0] c_read_seq;
  reg  [        SEND_W-1:0] c_slot;
  reg  [       CLASS_W-1:0] c_class;
  reg  [          TS_W-1:0] c_state;

  // D: map answer, state write, store reads
  reg                       d_valid;
  reg                       d_engine;
  reg  [`VTR_TAKE_OP_W-1:0] d_op;
  reg  [        CONN_W-1:0] d_conn;
  reg  [    `VTR_GEN_W-1:0] d_gen;
  reg  [         SEQ_W-1:0] d_seq;
  reg                       d_live;
  reg                       d_insert;
  reg                       d_stalled;
  reg                       d_pick_act;
  reg  [    `VTR_PSN_W-1:0] d_first_psn;
  reg  [         SEQ_W-1:0] d_send_seq;
  reg  [         SEQ_W-1:0] d_read_seq;
  reg  [        SEND_W-1:0] d_slot;
  reg  [       CLASS_W-1:0] d_class;
  reg  [          TS_W-1:0] d_state;

  // E: store data, answer
  reg                       e_valid;
  reg                       e_hit;
  reg                       e_read;
  reg                       e_bound;  // bound by this lookup
  reg  [    `VTR_PSN_W-1:0] e_first_psn;
  reg  [         SEQ_W-1:0] e_msg_id;

  // State write of the last cycle, for the stage B forward
  reg                       w_valid_reg;
  reg  [        CONN_W-1:0] w_conn_reg;
  reg  [          TS_W-1:0] w_word_reg;

  // ==========================================================================
  // ACCEPT
  // ==========================================================================

  wire                      answer_ready;
  wire [ANSWER_COUNT_W-1:0] answer_count;
  wire [ FAULT_COUNT_W-1:0] fault_count;
  wire [ FAULT_COUNT_W-1:0] report_count;
  wire [               2:0] looks_in_flight;
  wire [ FAULT_COUNT_W-1:0] free_count;
  wire                      engine_clash;
  wire                      act_clash;
  wire                      look_clash;
  wire                      engine_go;
  wire                      act_go;
  wire                      look_go;
  wire                      look_room;
  wire                      a_valid;
  wire [        CONN_W-1:0] a_conn;

  // An operation waits while one of its connection is in stage B or C, so
  // it reads the state after that one has written it.
  assign engine_clash = (b_valid && b_conn == s_eng_conn) || (c_valid && c_conn == s_eng_conn);
  assign act_clash = (b_valid && b_conn == s_act_conn) || (c_valid && c_conn == s_act_conn);
  assign look_clash = (b_valid && b_conn == s_look_conn) || (c_valid && c_conn == s_look_conn) ||
      (wait_accept && wait_accept_conn == s_look_conn) ||
      (wait_engine && hold_engine_conn == s_look_conn);

  // Every lookup in flight must find room for its answer and for a fault,
  // because no stage waits once an operation is taken.
  assign looks_in_flight = {2'd0, b_valid && !b_engine} + {2'd0, c_valid && !c_engine} +
      {2'd0, d_valid && !d_engine} + {2'd0, e_valid};
  assign look_room = ({1'b0, looks_in_flight} + answer_count < ANSWER_DEPTH) &&
      (fault_count <= FAULT_DEPTH - 4) && (report_count <= FAULT_DEPTH - 4);

  // The engine goes first, then activations, then lookups. An activation
  // and a lookup are never taken in one cycle, so a lookup sees every
  // activation taken before it.
  assign engine_go = init_done && s_eng_valid && !engine_clash;
  assign act_go = init_done && s_act_valid && !engine_go && !act_clash &&
      (free_count <= FAULT_DEPTH - 4);
  assign look_go = init_done && s_look_valid && !engine_go && !act_go && !look_clash &&
      !map_wait && look_room;
  assign s_eng_ready = engine_go;
  assign s_act_ready = act_go;
  assign s_look_ready = look_go;
  assign a_valid = engine_go || act_go || look_go;
  assign a_conn = engine_go ? s_eng_conn : act_go ? s_act_conn : s_look_conn;

  // A lookup taken in or after the cycle the engine takes a fault or command
  // of its connection misses.
  wire a_dead;
  assign a_dead = (hold_accept && hold_accept_conn == s_look_conn) ||
      (hold_engine && hold_engine_conn == s_look_conn);

  // Class of an appended send descriptor
  wire [CLASS_W-1:0] a_class;
  wire [        7:0] a_opcode;
  wire [        7:0] a_flags;

  assign a_opcode = s_eng_desc[`VTR_SDESC_OPCODE];
  assign a_flags = s_eng_desc[`VTR_SDESC_FLAGS];
  assign a_class[`VTR_SCLASS_READ] = (a_opcode == `VTR_SDESC_OP_READ);
  assign a_class[`VTR_SCLASS_SEND] = (a_opcode == `VTR_SDESC_OP_SEND);
  assign a_class[`VTR_SCLASS_MALFORMED] = (a_opcode != `VTR_SDESC_OP_SEND &&
      a_opcode != `VTR_SDESC_OP_WRITE && a_opcode != `VTR_SDESC_OP_READ) ||
      (a_flags[7:1] != 7'd0) || s_eng_desc[63];

  // ==========================================================================
  // STORES
  // ==========================================================================

  // Take state
  reg             w_en;
  reg  [TS_W-1:0] w_word;
  wire [TS_W-1:0] state_rdata;

  vtr_ram_1r1w #(
      .DEPTH(CONN_COUNT),
      .WIDTH(TS_W)
  ) u_state (
      .clk  (clk),
      .rst  (rst),
      .we   (clear_valid || w_en),
      .waddr(clear_valid ? clear_conn : d_conn),
      .wdata(clear_valid ? {TS_W{1'b0}} : w_word),
      .re   (a_valid),
      .raddr(a_conn),
      .rdata(state_rdata)
  );

  // Bind sequence copy for the engine
  vtr_ram_1r1w #(
      .DEPTH(CONN_COUNT),
      .WIDTH(SEQ_W)
  ) u_bind_copy (
      .clk  (clk),
      .rst  (rst),
      .we   (clear_valid || w_en),
      .waddr(clear_valid ? clear_conn : d_conn),
      .wdata(clear_valid ? {SEQ_W{1'b0}} : w_word[T_BIND+:SEQ_W]),
      .re   (s_bind_read),
      .raddr(s_bind_conn),
      .rdata(m_bind)
  );

  // Send list links: next slot and its class
  reg                       link_we;
  reg  [        SEND_W-1:0] link_waddr;
  reg  [SEND_W+CLASS_W-1:0] link_wdata;
  wire [SEND_W+CLASS_W-1:0] link_rdata;

  vtr_ram_1r1w #(
      .DEPTH(SEND_SLOTS),
      .WIDTH(SEND_W + CLASS_W)
  ) u_send_link (
      .clk  (clk),
      .rst  (rst),
      .we   (link_we),
      .waddr(link_waddr),
      .wdata(link_wdata),
      .re   (c_valid),
      .raddr(c_state[T_SEND_HEAD+:SEND_W]),
      .rdata(link_rdata)
  );

  // Activated read work links
  reg               act_we;
  reg  [READ_W-1:0] act_waddr;
  reg  [READ_W-1:0] act_wdata;
  wire [READ_W-1:0] act_rdata;

  vtr_ram_1r1w #(
      .DEPTH(READ_SLOTS),
      .WIDTH(READ_W)
  ) u_read_link (
      .clk  (clk),
      .rst  (rst),
      .we   (act_we),
      .waddr(act_waddr),
      .wdata(act_wdata),
      .re   (c_valid),
      .raddr(c_state[T_ACT_HEAD+:READ_W]),
      .rdata(act_rdata)
  );

  // Descriptor bodies, written as they are fetched
  wire [BODY_W-1:0] body_rdata;
  reg               body_re;
  reg  [ PTR_W-1:0] read_ptr;

  vtr_ram_1r1w #(
      .DEPTH(SEND_SLOTS),
      .WIDTH(BODY_W)
  ) u_body (
      .clk(clk),
      .rst(rst),
      .we(engine_go && s_eng_op == `VTR_TAKE_OP_APPEND),
      .waddr(s_eng_slot),
      .wdata({
        s_eng_desc[`VTR_SDESC_RADDR],
        s_eng_desc[`VTR_SDESC_RKEY],
        s_eng_desc[`VTR_SDESC_LKEY],
        s_eng_desc[`VTR_SDESC_LADDR],
        s_eng_desc[`VTR_SDESC_LENGTH],
        s_eng_desc[`VTR_SDESC_OPCODE]
      }),
      .re(body_re),
      .raddr(read_ptr[SEND_W-1:0]),
      .rdata(body_rdata)
  );

  // Message id and first PSN of every bound send descriptor, and first PSN
  // of every bound read work item, written by the take that binds it
  reg                   bind_we;
  reg  [     PTR_W-1:0] bind_waddr;
  reg  [    BIND_W-1:0] bind_wdata;
  reg                   bind_re;
  wire [    BIND_W-1:0] send_bind_rdata;
  wire [`VTR_PSN_W-1:0] read_bind_rdata;
  wire                  bind_is_read;
  reg                   bind_read_reg;
  wire [    BIND_W-1:0] bind_rdata;

  assign bind_is_read = (bind_waddr >= SEND_SLOTS[PTR_W-1:0]);
  assign bind_rdata   = bind_read_reg ? {{SEQ_W{1'b0}}, read_bind_rdata} : send_bind_rdata;

  vtr_ram_1r1w #(
      .DEPTH(SEND_SLOTS),
      .WIDTH(BIND_W)
  ) u_send_binding (
      .clk  (clk),
      .rst  (rst),
      .we   (bind_we && !bind_is_read),
      .waddr(bind_waddr[SEND_W-1:0]),
      .wdata(bind_wdata),
      .re   (bind_re && (read_ptr < SEND_SLOTS[PTR_W-1:0])),
      .raddr(read_ptr[SEND_W-1:0]),
      .rdata(send_bind_rdata)
  );

  vtr_ram_1r1w #(
      .DEPTH(READ_SLOTS),
      .WIDTH(`VTR_PSN_W)
  ) u_read_binding (
      .clk  (clk),
      .rst  (rst),
      .we   (bind_we && bind_is_read),
      .waddr(bind_waddr[READ_W-1:0]),
      .wdata(bind_wdata[0+:`VTR_PSN_W]),
      .re   (bind_re && (read_ptr >= SEND_SLOTS[PTR_W-1:0])),
      .raddr(read_ptr[READ_W-1:0]),
      .rdata(read_bind_rdata)
  );

  // ==========================================================================
  // STAGE B: CHOICE
  // ==========================================================================

  wire [TS_W-1:0] b_state;
  wire            b_live;
  wire            b_pick_act;
  wire            b_pick_send;
  wire            b_insert;
  wire            b_stalled;

  assign b_state = (w_valid_reg && w_conn_reg == b_conn) ? w_word_reg : state_rdata;
  assign b_live = b_state[T_VALID] && !b_state[T_ERROR] && !b_dead &&
      (b_state[T_GEN+:`VTR_GEN_W] == b_gen);

  // Read work and send descriptors take turns when both wait
  assign b_pick_act = b_state[T_ACT_VALID] && (!b_state[T_LAST_READ] || !b_state[T_SEND_VALID]);
  assign b_pick_send = !b_pick_act && b_state[T_SEND_VALID];
  assign b_insert = b_take && b_live && (b_pick_act || b_pick_send);

  // A take that the engine's hold turns into a miss wakes the pacer while
  // work is queued, because a fault of an older generation changes nothing
  // and no other wake-up would follow.
  assign b_stalled = b_take && b_dead && b_state[T_VALID] && !b_state[T_ERROR] &&
      (b_state[T_GEN+:`VTR_GEN_W] == b_gen) && (b_pick_act || b_pick_send);

  // Every lookup asks the map, live or not, so the answer stage always has
  // a map answer to take.
  assign m_map_valid = b_valid && !b_engine;
  assign m_map_code = b_insert ? MAP_INSERT : MAP_FIND;
  assign m_map_conn = b_conn;
  assign m_map_gen = b_gen;
  assign m_map_key = b_seq;
  assign m_map_ptr = b_pick_act ?
      (SEND_SLOTS[PTR_W-1:0] + {{(PTR_W - READ_W) {1'b0}}, b_state[T_ACT_HEAD+:READ_W]}) :
      {{(PTR_W - SEND_W) {1'b0}}, b_state[T_SEND_HEAD+:SEND_W]};
  assign m_map_flag = b_pick_send && b_state[T_SEND_CLASS+`VTR_SCLASS_READ];

  // ==========================================================================
  // STAGE D: OUTCOME
  // ==========================================================================

  wire [ READ_W-1:0] d_act_head;
  wire [ SEND_W-1:0] d_send_head;
  wire [CLASS_W-1:0] d_head_class;
  wire [  PTR_W-1:0] d_cand_ptr;
  wire               d_hit;
  wire               d_bind;
  wire               d_full;
  wire               d_malformed;
  reg  [  SEQ_W-1:0] d_msg_id;
  reg                fault_push;

  assign d_act_head = d_state[T_ACT_HEAD+:READ_W];
  assign d_send_head = d_state[T_SEND_HEAD+:SEND_W];
  assign d_head_class = d_state[T_SEND_CLASS+:CLASS_W];
  assign d_cand_ptr = d_pick_act ?
      (SEND_SLOTS[PTR_W-1:0] + {{(PTR_W - READ_W) {1'b0}}, d_act_head}) :
      {{(PTR_W - SEND_W) {1'b0}}, d_send_head};
  assign d_hit = d_valid && !d_engine && d_live && s_map_hit;
  assign d_bind = d_valid && !d_engine && d_insert && !s_map_hit && !s_map_full;
  assign d_full = d_valid && !d_engine && d_insert && !s_map_hit && s_map_full;
  assign d_malformed = !d_pick_act && d_head_class[`VTR_SCLASS_MALFORMED];

  always @* begin
    if (d_head_class[`VTR_SCLASS_SEND]) begin
      d_msg_id = d_send_seq;
    end else if (d_head_class[`VTR_SCLASS_READ]) begin
      d_msg_id = d_read_seq;
    end else begin
      d_msg_id = d_seq;
    end
  end

  // LIST STEPS
  reg [TS_W-1:0] send_popped;
  reg [TS_W-1:0] act_popped;

  always @* begin
    send_popped = d_state;
    if (d_send_head == d_state[T_SEND_TAIL+:SEND_W]) begin
      send_popped[T_SEND_VALID] = 1'b0;
    end else begin
      send_popped[T_SEND_HEAD+:SEND_W]   = link_rdata[SEND_W-1:0];
      send_popped[T_SEND_CLASS+:CLASS_W] = link_rdata[SEND_W+:CLASS_W];
    end
    act_popped = d_state;
    if (d_act_head == d_state[T_ACT_TAIL+:READ_W]) begin
      act_popped[T_ACT_VALID] = 1'b0;
    end else begin
      act_popped[T_ACT_HEAD+:READ_W] = act_rdata;
    end
  end

  // STATE UPDATE
  always @* begin
    w_en       = 1'b0;
    w_word     = d_state;
    link_we    = 1'b0;
    link_waddr = d_state[T_SEND_TAIL+:SEND_W];
    link_wdata = {d_class, d_slot};
    act_we     = 1'b0;
    act_waddr  = d_state[T_ACT_TAIL+:READ_W];
    act_wdata  = d_slot[READ_W-1:0];
    fault_push = 1'b0;

    if (d_valid && d_engine) begin
      w_en = 1'b1;
      case (d_op)
        `VTR_TAKE_OP_CREATE: begin
          w_word = {TS_W{1'b0}};
          w_word[T_VALID] = 1'b1;
          w_word[T_GEN+:`VTR_GEN_W] = d_gen;
        end
        `VTR_TAKE_OP_HOLD: begin
          w_word[T_ERROR] = 1'b1;
        end
        `VTR_TAKE_OP_APPEND: begin
          if (d_state[T_SEND_VALID]) begin
            link_we = 1'b1;
          end else begin
            w_word[T_SEND_HEAD+:SEND_W]   = d_slot;
            w_word[T_SEND_CLASS+:CLASS_W] = d_class;
          end
          w_word[T_SEND_VALID] = 1'b1;
          w_word[T_SEND_TAIL+:SEND_W] = d_slot;
        end
        `VTR_TAKE_OP_ACTIVATE: begin
          if (d_live) begin
            if (d_state[T_ACT_VALID]) begin
              act_we = 1'b1;
            end else begin
              w_word[T_ACT_HEAD+:READ_W] = d_slot[READ_W-1:0];
            end
            w_word[T_ACT_VALID] = 1'b1;
            w_word[T_ACT_TAIL+:READ_W] = d_slot[READ_W-1:0];
          end
        end
        `VTR_TAKE_OP_POP_SEND: begin
          if (d_state[T_SEND_VALID]) begin
            w_word = send_popped;
          end
        end
        default: begin
          if (d_state[T_ACT_VALID]) begin
            w_word = act_popped;
          end
        end
      endcase
    end

    // A malformed descriptor is bound and refused, and its connection stops
    // here at once, because the engine takes the fault some cycles later.
    if (d_bind) begin
      w_en = 1'b1;
      w_word = d_pick_act ? act_popped : send_popped;
      w_word[T_BIND+:SEQ_W] = d_seq + 1'b1;
      w_word[T_LAST_READ] = d_pick_act;
      if (d_malformed) begin
        w_word[T_ERROR] = 1'b1;
        w_word[T_NAMED] = 1'b1;
        w_word[T_NAMED_SEQ+:SEQ_W] = d_seq;
        fault_push = 1'b1;
      end
    end
  end

  // STORE READS
  always @* begin
    read_ptr = d_hit ? s_map_ptr : d_cand_ptr;
    body_re = (d_hit || (d_bind && !d_malformed)) && (read_ptr < SEND_SLOTS[PTR_W-1:0]);
    bind_re = d_hit;
    bind_we = d_bind;
    bind_waddr = d_cand_ptr;
    bind_wdata = {d_msg_id, d_first_psn};
  end

  assign m_read_re   = (d_hit || d_bind) && (read_ptr >= SEND_SLOTS[PTR_W-1:0]);
  assign m_read_addr = read_ptr[READ_W-1:0];

  // ==========================================================================
  // PIPELINE
  // ==========================================================================

  always @(posedge clk) begin
    if (rst) begin
      b_valid      <= 1'b0;
      c_valid      <= 1'b0;
      d_valid      <= 1'b0;
      e_valid      <= 1'b0;
      w_valid_reg  <= 1'b0;
      m_eng_valid  <= 1'b0;
      m_wake_valid <= 1'b0;
    end else begin
      b_valid <= a_valid;
      c_valid <= b_valid;
      d_valid <= c_valid;
      e_valid <= d_valid && !d_engine;
      w_valid_reg <= w_en;
      m_eng_valid <= d_valid && d_engine &&
          (d_op == `VTR_TAKE_OP_CREATE || d_op == `VTR_TAKE_OP_HOLD ||
           d_op == `VTR_TAKE_OP_POP_SEND || d_op == `VTR_TAKE_OP_POP_READ);
      m_wake_valid <= (d_valid && d_engine && d_op == `VTR_TAKE_OP_APPEND) ||
          (d_valid && d_engine && d_op == `VTR_TAKE_OP_ACTIVATE && d_live) || d_full ||
          (d_valid && !d_engine && d_stalled);
    end

    // Stage B
    b_engine      <= engine_go || act_go;
    b_op          <= act_go ? `VTR_TAKE_OP_ACTIVATE : s_eng_op;
    b_conn        <= a_conn;
    b_gen         <= engine_go ? s_eng_gen : act_go ? s_act_gen : s_look_gen;
    b_seq         <= s_look_seq;
    b_take        <= s_look_take;
    b_dead        <= a_dead && look_go;
    b_first_psn   <= s_look_first_psn;
    b_send_seq    <= s_look_send_seq;
    b_read_seq    <= s_look_read_seq;
    b_slot        <= act_go ? {{(SEND_W - READ_W) {1'b0}}, s_act_slot} : s_eng_slot;
    b_class       <= a_class;

    // Stage C
    c_engine      <= b_engine;
    c_op          <= b_op;
    c_conn        <= b_conn;
    c_gen         <= b_gen;
    c_seq         <= b_seq;
    c_live        <= b_live;
    c_insert      <= b_insert;
    c_stalled     <= b_stalled;
    c_pick_act    <= b_pick_act;
    c_first_psn   <= b_first_psn;
    c_send_seq    <= b_send_seq;
    c_read_seq    <= b_read_seq;
    c_slot        <= b_slot;
    c_class       <= b_class;
    c_state       <= b_state;

    // Stage D
    d_engine      <= c_engine;
    d_op          <= c_op;
    d_conn        <= c_conn;
    d_gen         <= c_gen;
    d_seq         <= c_seq;
    d_live        <= c_live;
    d_insert      <= c_insert;
    d_stalled     <= c_stalled;
    d_pick_act    <= c_pick_act;
    d_first_psn   <= c_first_psn;
    d_send_seq    <= c_send_seq;
    d_read_seq    <= c_read_seq;
    d_slot        <= c_slot;
    d_class       <= c_class;
    d_state       <= c_state;

    // Stage E
    e_hit         <= d_hit || (d_bind && !d_malformed);
    e_read        <= (read_ptr >= SEND_SLOTS[PTR_W-1:0]);
    bind_read_reg <= (read_ptr >= SEND_SLOTS[PTR_W-1:0]);
    e_bound       <= d_bind;
    e_first_psn   <= d_first_psn;
    e_msg_id      <= d_msg_id;

    // Forward register and engine answers
    w_conn_reg    <= d_conn;
    w_word_reg    <= w_word;
    if (d_valid && d_engine && d_op != `VTR_TAKE_OP_APPEND && d_op != `VTR_TAKE_OP_ACTIVATE) begin
      m_eng_empty     <= (d_op == `VTR_TAKE_OP_POP_SEND) ? !d_state[T_SEND_VALID] :
          !d_state[T_ACT_VALID];
      m_eng_slot      <= (d_op == `VTR_TAKE_OP_POP_SEND) ? d_send_head :
          {{(SEND_W - READ_W) {1'b0}}, d_act_head};
      m_eng_bind <= d_state[T_BIND+:SEQ_W];
      m_eng_named <= d_state[T_NAMED];
      m_eng_named_seq <= d_state[T_NAMED_SEQ+:SEQ_W];
    end
    m_wake_conn <= d_conn;
    m_wake_cause <= (d_valid && d_engine && d_op == `VTR_TAKE_OP_ACTIVATE) ?
        `VTR_WAKE_READ_REQ : `VTR_WAKE_DOORBELL;
  end

  // ==========================================================================
  // ANSWERS
  // ==========================================================================

  wire [ANSWER_W-1:0] answer;
  wire [  BIND_W-1:0] e_binding;

  assign e_binding = e_bound ? {e_msg_id, e_first_psn} : bind_rdata;
  assign answer = !e_hit ? {ANSWER_W{1'b0}} : e_read ? {
    1'b1,
    1'b1,
    8'd0,
    s_read_data[`VTR_RWORK_LEN],
    s_read_data[`VTR_RWORK_VADDR],
    s_read_data[`VTR_RWORK_KEY],
    s_read_data[`VTR_RWORK_SINK_VADDR],
    s_read_data[`VTR_RWORK_SINK_KEY],
    s_read_data[`VTR_RWORK_READ_SEQ],
    e_binding[0+:`VTR_PSN_W]
  } : {
    1'b1,
    1'b0,
    body_rdata[B_OPCODE+:8],
    body_rdata[B_LENGTH+:`VTR_LEN_W],
    body_rdata[B_LADDR+:`VTR_ADDR_W],
    body_rdata[B_LKEY+:`VTR_KEY_W],
    body_rdata[B_RADDR+:`VTR_ADDR_W],
    body_rdata[B_RKEY+:`VTR_KEY_W],
    e_binding
  };

  vtr_fifo #(
      .WIDTH  (ANSWER_W),
      .DEPTH  (ANSWER_DEPTH),
      .STORAGE("FLOP")
  ) u_answers (
      .clk(clk),
      .rst(rst),
      .s_valid(e_valid),
      .s_ready(answer_ready),
      .s_data(answer),
      .m_valid(m_look_valid),
      .m_ready(m_look_ready),
      .m_data({
        m_look_hit,
        m_look_read_response,
        m_look_opcode,
        m_look_length,
        m_look_laddr,
        m_look_lkey,
        m_look_raddr,
        m_look_rkey,
        m_look_msg_id,
        m_look_first_psn
      }),
      .count(answer_count),
      .almost_full()
  );

  // FAULTS
  wire fault_ready;
  wire report_ready;

  vtr_fifo #(
      .WIDTH  (CONN_W + `VTR_GEN_W),
      .DEPTH  (FAULT_DEPTH),
      .STORAGE("FLOP")
  ) u_faults (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (fault_push),
      .s_ready    (fault_ready),
      .s_data     ({d_conn, d_gen}),
      .m_valid    (m_fault_valid),
      .m_ready    (m_fault_ready),
      .m_data     ({m_fault_conn, m_fault_gen}),
      .count      (fault_count),
      .almost_full()
  );

  // A stale activation or one of a connection in error gives its slot back
  wire free_ready;

  vtr_fifo #(
      .WIDTH  (READ_W),
      .DEPTH  (FAULT_DEPTH),
      .STORAGE("FLOP")
  ) u_frees (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (d_valid && d_engine && d_op == `VTR_TAKE_OP_ACTIVATE && !d_live),
      .s_ready    (free_ready),
      .s_data     (d_slot[READ_W-1:0]),
      .m_valid    (m_free_valid),
      .m_ready    (m_free_ready),
      .m_data     (m_free_slot),
      .count      (free_count),
      .almost_full()
  );

  vtr_fifo #(
      .WIDTH  (CONN_W + `VTR_GEN_W),
      .DEPTH  (FAULT_DEPTH),
      .STORAGE("FLOP")
  ) u_reports (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (fault_push),
      .s_ready    (report_ready),
      .s_data     ({d_conn, d_gen}),
      .m_valid    (m_report_valid),
      .m_ready    (m_report_ready),
      .m_data     ({m_report_conn, m_report_gen}),
      .count      (report_count),
      .almost_full()
  );

endmodule
