// Connection context store with a locked read-modify-write cache.
`include "vtr_defs.vh"

module vtr_ctx_store #(
    parameter CONN_COUNT   = `VTR_CONN_MAX,
    parameter CLIENT_COUNT = 5,
    parameter LINE_COUNT   = `VTR_CACHE_LINES,
    parameter RESP_DEPTH   = 4,
    parameter CONN_W       = $clog2(CONN_COUNT)  // derived
) (
    input  wire clk,
    input  wire rst,
    output wire init_done,

    // Requests
    input  wire [               CLIENT_COUNT-1:0] s_req_valid,
    output wire [               CLIENT_COUNT-1:0] s_req_ready,
    input  wire [ CLIENT_COUNT*`VTR_CTX_OP_W-1:0] s_req_op,
    input  wire [CLIENT_COUNT*`VTR_CTX_REC_W-1:0] s_req_rec,
    input  wire [        CLIENT_COUNT*CONN_W-1:0] s_req_conn,
    input  wire [    CLIENT_COUNT*`VTR_GEN_W-1:0] s_req_gen,
    input  wire [    CLIENT_COUNT*`VTR_CFG_W-1:0] s_req_data,

    // Writebacks
    input  wire [               CLIENT_COUNT-1:0] s_write_valid,
    output wire [               CLIENT_COUNT-1:0] s_write_ready,
    input  wire [ CLIENT_COUNT*`VTR_CTX_OP_W-1:0] s_write_op,
    input  wire [CLIENT_COUNT*`VTR_CTX_REC_W-1:0] s_write_rec,
    input  wire [        CLIENT_COUNT*CONN_W-1:0] s_write_conn,
    input  wire [    CLIENT_COUNT*`VTR_CFG_W-1:0] s_write_data,

    // Responses
    output wire [           CLIENT_COUNT-1:0] m_rsp_valid,
    input  wire [           CLIENT_COUNT-1:0] m_rsp_ready,
    output wire [CLIENT_COUNT*`VTR_CFG_W-1:0] m_rsp_data,
    output wire [           CLIENT_COUNT-1:0] m_rsp_mismatch
);

  localparam OP_W = `VTR_CTX_OP_W;
  localparam REC_W = `VTR_CTX_REC_W;
  localparam GEN_W = `VTR_GEN_W;
  localparam DATA_W = `VTR_CFG_W;
  localparam REQ_W = `VTR_REQ_W;
  localparam RSP_W = `VTR_RSP_W;
  localparam RECORD_W = (REQ_W > RSP_W) ? REQ_W : RSP_W;  // widest cached record
  localparam TAG_W = CONN_W + 1;
  localparam LINE_W = (LINE_COUNT > 1) ? $clog2(LINE_COUNT) : 1;
  localparam CLIENT_W = (CLIENT_COUNT > 1) ? $clog2(CLIENT_COUNT) : 1;
  localparam CREDIT_W = $clog2(RESP_DEPTH + 1);
  localparam [CREDIT_W-1:0] CREDIT_LIMIT = RESP_DEPTH;
  localparam [CONN_W-1:0] LAST_CONN = {CONN_W{1'b1}};  // CONN_COUNT is a power of two
  localparam [OP_W-1:0] OP_SNAPSHOT = `VTR_CTX_OP_SNAPSHOT;
  localparam [OP_W-1:0] OP_LOCK = `VTR_CTX_OP_LOCK;
  localparam [OP_W-1:0] OP_WRITEBACK = `VTR_CTX_OP_WRITEBACK;
  localparam [OP_W-1:0] OP_RELEASE = `VTR_CTX_OP_RELEASE;
  localparam [REC_W-1:0] REC_CFG = `VTR_CTX_REC_CFG;

  integer              c;

  // ==========================================================================
  // INITIALIZATION SWEEP
  // ==========================================================================

  reg     [CONN_W-1:0] init_index_reg;
  reg                  init_done_reg;

  assign init_done = init_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      init_index_reg <= {CONN_W{1'b0}};
      init_done_reg  <= 1'b0;
    end else if (!init_done_reg) begin
      init_index_reg <= init_index_reg + 1'b1;
      if (init_index_reg == LAST_CONN) begin
        init_done_reg <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // STAGE A: ARBITRATION
  // ==========================================================================

  reg [CLIENT_COUNT-1:0] park_valid_reg;
  reg [CLIENT_COUNT-1:0] park_wake_reg;
  reg [CLIENT_COUNT-1:0] park_any_reg;  // parked for a full cache, any unlock wakes it
  reg [REC_W-1:0] park_rec_reg[0:CLIENT_COUNT-1];
  reg [CONN_W-1:0] park_conn_reg[0:CLIENT_COUNT-1];
  reg [GEN_W-1:0] park_gen_reg[0:CLIENT_COUNT-1];
  reg [CREDIT_W-1:0] credit_reg[0:CLIENT_COUNT-1];

  reg [CLIENT_COUNT-1:0] class_writeback;
  reg [CLIENT_COUNT-1:0] write_lane;  // class 1 comes from the writeback port
  reg [CLIENT_COUNT-1:0] class_parked;
  reg [CLIENT_COUNT-1:0] class_new;
  reg [CLIENT_COUNT-1:0] class_config;
  reg [CLIENT_COUNT-1:0] may_ask;
  reg [CLIENT_COUNT-1:0] asks_config;
  wire [CLIENT_COUNT-1:0] config_grant;
  reg [CLIENT_COUNT-1:0] lock_in_lookup;
  wire [CLIENT_COUNT-1:0] arb_request;
  wire [CLIENT_COUNT-1:0] grant;
  wire [CLIENT_W-1:0] grant_index;
  wire grant_valid;
  wire grant_writeback;
  wire grant_parked;
  wire grant_new;
  wire [CLIENT_COUNT-1:0] rsp_pop;

  reg l_valid_reg;
  reg [CLIENT_W-1:0] l_client_reg;
  reg [OP_W-1:0] l_op_reg;

  always @* begin
    for (c = 0; c < CLIENT_COUNT; c = c + 1) begin
      lock_in_lookup[c] = l_valid_reg && (l_op_reg == OP_LOCK) && (l_client_reg == c[CLIENT_W-1:0]);
      write_lane[c] = init_done_reg && s_write_valid[c];
      class_writeback[c] = write_lane[c] || (init_done_reg && s_req_valid[c] &&
          ((s_req_op[c*OP_W+:OP_W] == OP_WRITEBACK) || (s_req_op[c*OP_W+:OP_W] == OP_RELEASE)));
      class_parked[c] = init_done_reg && park_valid_reg[c] && park_wake_reg[c];
      may_ask[c] = init_done_reg && s_req_valid[c] && !park_valid_reg[c] &&
          !lock_in_lookup[c] && (credit_reg[c] != CREDIT_LIMIT) &&
          ((s_req_op[c*OP_W+:OP_W] == OP_SNAPSHOT) || (s_req_op[c*OP_W+:OP_W] == OP_LOCK));
      asks_config[c] = (s_req_rec[c*REC_W+:REC_W] == REC_CFG);
      class_new[c] = may_ask[c] && !asks_config[c];
      class_config[c] = may_ask[c] && asks_config[c];
    end
  end

  assign arb_request = (|class_writeback) ? class_writeback :
      ((|class_parked) ? class_parked : class_new);
  assign grant_writeback = |class_writeback;
  assign grant_parked = !grant_writeback && (|class_parked);
  assign grant_new = !grant_writeback && !(|class_parked);

  // The writeback port wins over the request port of its own client, so a
  // lock held at the request port never delays that client's writebacks.
  assign s_write_ready = grant & write_lane;
  assign s_req_ready = (grant & ~write_lane & {CLIENT_COUNT{!grant_parked}}) | config_grant;

  vtr_rr_arb #(
      .N(CLIENT_COUNT)
  ) u_arb (
      .clk        (clk),
      .rst        (rst),
      .request    (arb_request),
      .accept     (grant_valid),
      .lock       (1'b0),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  // Selected request
  reg [  OP_W-1:0] a_op;
  reg [ REC_W-1:0] a_rec;
  reg [CONN_W-1:0] a_conn;
  reg [ GEN_W-1:0] a_gen;
  reg [DATA_W-1:0] a_data;

  always @* begin
    a_op   = {OP_W{1'b0}};
    a_rec  = {REC_W{1'b0}};
    a_conn = {CONN_W{1'b0}};
    a_gen  = {GEN_W{1'b0}};
    a_data = {DATA_W{1'b0}};
    for (c = 0; c < CLIENT_COUNT; c = c + 1) begin
      if (grant[c]) begin
        if (grant_parked) begin
          a_op   = a_op | OP_LOCK;
          a_rec  = a_rec | park_rec_reg[c];
          a_conn = a_conn | park_conn_reg[c];
          a_gen  = a_gen | park_gen_reg[c];
        end else if (write_lane[c]) begin
          a_op   = a_op | s_write_op[c*OP_W+:OP_W];
          a_rec  = a_rec | s_write_rec[c*REC_W+:REC_W];
          a_conn = a_conn | s_write_conn[c*CONN_W+:CONN_W];
          a_data = a_data | s_write_data[c*DATA_W+:DATA_W];
        end else begin
          a_op   = a_op | s_req_op[c*OP_W+:OP_W];
          a_rec  = a_rec | s_req_rec[c*REC_W+:REC_W];
          a_conn = a_conn | s_req_conn[c*CONN_W+:CONN_W];
          a_gen  = a_gen | s_req_gen[c*GEN_W+:GEN_W];
          a_data = a_data | s_req_data[c*DATA_W+:DATA_W];
        end
      end
    end
  end

  // Credits
  // A client whose writeback port wins may still offer a lock at its request
  // port, so only a class 3 grant takes a credit.
  wire [CLIENT_COUNT-1:0] credit_take = (grant & {CLIENT_COUNT{grant_new}}) | config_grant;

  always @(posedge clk) begin
    if (rst) begin
      for (c = 0; c < CLIENT_COUNT; c = c + 1) begin
        credit_reg[c] <= {CREDIT_W{1'b0}};
      end
    end else begin
      for (c = 0; c < CLIENT_COUNT; c = c + 1) begin
        if (credit_take[c] && !rsp_pop[c]) begin
          credit_reg[c] <= credit_reg[c] + 1'b1;
        end else if (!credit_take[c] && rsp_pop[c]) begin
          credit_reg[c] <= credit_reg[c] - 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // STAGE L: LOOKUP
  // ==========================================================================

  reg [ REC_W-1:0] l_rec_reg;
  reg [CONN_W-1:0] l_conn_reg;
  reg [ GEN_W-1:0] l_gen_reg;
  reg [DATA_W-1:0] l_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      l_valid_reg <= 1'b0;
    end else begin
      l_valid_reg <= grant_valid;
    end
  end

  always @(posedge clk) begin
    if (grant_valid) begin
      l_client_reg <= grant_index;
      l_op_reg     <= a_op;
      l_rec_reg    <= a_rec;
      l_conn_reg   <= a_conn;
      l_gen_reg    <= a_gen;
      l_data_reg   <= a_data;
    end
  end

  // Configuration snapshots never reach this stage.
  wire              l_is_cfg = (l_rec_reg == REC_CFG);
  wire              l_rec_bit = l_rec_reg[1];  // requester 0, responder 1
  wire [ TAG_W-1:0] l_tag = {l_rec_bit, l_conn_reg};
  wire              l_snapshot = (l_op_reg == OP_SNAPSHOT) && !l_is_cfg;
  wire              l_lock = (l_op_reg == OP_LOCK) && !l_is_cfg;
  wire              l_cfg_write = (l_op_reg == OP_WRITEBACK) && l_is_cfg;
  wire              l_writeback = (l_op_reg == OP_WRITEBACK) && !l_is_cfg;
  wire              l_release = (l_op_reg == OP_RELEASE) && !l_is_cfg;

  wire              hit;
  wire [LINE_W-1:0] hit_line;
  wire              hit_locked;
  wire              victim_found;
  wire [LINE_W-1:0] victim_line;
  wire              victim_valid;
  wire              victim_dirty;
  wire [ TAG_W-1:0] victim_tag;

  wire              l_lock_take = l_valid_reg && l_lock && hit && !hit_locked;
  wire              l_alloc = l_valid_reg && l_lock && !hit && victim_found;
  wire              l_park = l_valid_reg && l_lock && (hit ? hit_locked : !victim_found);
  wire              l_unlock = l_valid_reg && (l_writeback || l_release);
  wire              l_evict = l_alloc && victim_valid && victim_dirty;
  wire [LINE_W-1:0] l_line = l_alloc ? victim_line : hit_line;
  wire              l_snapshot_cached = l_valid_reg && l_snapshot;
  wire              l_cache_read = (l_snapshot_cached && hit) || l_lock_take || l_alloc;
  wire              l_sram_read = (l_snapshot_cached && !hit) || l_alloc;
  wire              l_respond = (l_valid_reg && l_snapshot) || l_lock_take || l_alloc;

  reg               r_valid_reg;
  reg               r_undo;
  reg  [LINE_W-1:0] r_line_reg;

  vtr_ctx_tags #(
      .LINE_COUNT(LINE_COUNT),
      .TAG_W     (TAG_W)
  ) u_tags (
      .clk         (clk),
      .rst         (rst),
      .lookup_tag  (l_tag),
      .hit         (hit),
      .hit_line    (hit_line),
      .hit_locked  (hit_locked),
      .victim_found(victim_found),
      .victim_line (victim_line),
      .victim_valid(victim_valid),
      .victim_dirty(victim_dirty),
      .victim_tag  (victim_tag),
      .alloc       (l_alloc),
      .lock_take   (l_lock_take),
      .unlock      (l_unlock),
      .unlock_dirty(l_writeback),
      .undo        (r_undo),
      .undo_line   (r_line_reg)
  );

  // ==========================================================================
  // RAMS
  // ==========================================================================

  // Generations
  // The record pipeline checks generations against a copy of the field
  // that configuration writes keep, because the configuration SRAM's only
  // port serves the snapshot pipeline.
  wire [GEN_W-1:0] gen_rdata;

  vtr_ram_1r1w #(
      .DEPTH(CONN_COUNT),
      .WIDTH(GEN_W)
  ) u_gen_ram (
      .clk  (clk),
      .rst  (rst),
      .we   (!init_done_reg || (l_valid_reg && l_cfg_write)),
      .waddr(init_done_reg ? l_conn_reg : init_index_reg),
      .wdata(init_done_reg ? l_data_reg[`VTR_CFG_GEN] : {GEN_W{1'b0}}),
      .re   (l_valid_reg && (l_snapshot || l_lock)),
      .raddr(l_conn_reg),
      .rdata(gen_rdata)
  );

  wire                evict_write;
  wire                evict_rec_bit;
  wire [  CONN_W-1:0] evict_conn;
  wire [RECORD_W-1:0] evict_data;
  wire [   REQ_W-1:0] req_rdata;
  wire [   RSP_W-1:0] rsp_rdata;

  vtr_ram_1r1w #(
      .DEPTH(CONN_COUNT),
      .WIDTH(REQ_W)
  ) u_req_ram (
      .clk  (clk),
      .rst  (rst),
      .we   (!init_done_reg || (evict_write && !evict_rec_bit)),
      .waddr(init_done_reg ? evict_conn : init_index_reg),
      .wdata(init_done_reg ? evict_data[REQ_W-1:0] : {REQ_W{1'b0}}),
      .re   (l_sram_read && !l_rec_bit),
      .raddr(l_conn_reg),
      .rdata(req_rdata)
  );

  vtr_ram_1r1w #(
      .DEPTH(CONN_COUNT),
      .WIDTH(RSP_W)
  ) u_rsp_ram (
      .clk  (clk),
      .rst  (rst),
      .we   (!init_done_reg || (evict_write && evict_rec_bit)),
      .waddr(init_done_reg ? evict_conn : init_index_reg),
      .wdata(init_done_reg ? evict_data[RSP_W-1:0] : {RSP_W{1'b0}}),
      .re   (l_sram_read && l_rec_bit),
      .raddr(l_conn_reg),
      .rdata(rsp_rdata)
  );

  wire                cache_write;
  wire [RECORD_W-1:0] cache_wdata;
  wire [RECORD_W-1:0] cache_rdata;

  vtr_ram_1r1w #(
      .DEPTH(LINE_COUNT),
      .WIDTH(RECORD_W)
  ) u_cache_ram (
      .clk  (clk),
      .rst  (rst),
      .we   (cache_write),
      .waddr(r_line_reg),
      .wdata(cache_wdata),
      .re   (l_cache_read),
      .raddr(l_line),
      .rdata(cache_rdata)
  );

  // ==========================================================================
  // STAGE R: DATA
  // ==========================================================================

  reg [CLIENT_W-1:0] r_client_reg;
  reg r_respond_reg;
  reg r_lock_granted_reg;
  reg r_alloc_reg;
  reg r_writeback_reg;
  reg r_cfg_write_reg;
  reg r_from_sram_reg;
  reg r_rec_bit_reg;
  reg [CONN_W-1:0] r_conn_reg;
  reg [GEN_W-1:0] r_gen_reg;
  reg [DATA_W-1:0] r_data_reg;
  reg r_evict_reg;
  reg [TAG_W-1:0] r_evict_tag_reg;
  reg r_cache_forward_reg;
  reg [RECORD_W-1:0] cache_forward_data_reg;
  reg r_sram_forward_reg;
  reg [RECORD_W-1:0] sram_forward_data_reg;

  wire [RECORD_W-1:0] cache_data;
  wire [RECORD_W-1:0] sram_data;
  wire [RECORD_W-1:0] sram_raw;
  wire generation_match;
  wire [DATA_W-1:0] rsp_data;
  wire [CLIENT_COUNT-1:0] rsp_push;

  // Bypasses
  // A read and a write of one RAM address in the same cycle return the old
  // data, so the write is compared in stage L and its data substituted here.
  wire l_cache_hazard = l_cache_read && cache_write && (l_line == r_line_reg);
  wire l_sram_hazard = l_sram_read && evict_write && ({l_rec_bit, l_conn_reg} == r_evict_tag_reg);

  always @(posedge clk) begin
    if (rst) begin
      r_valid_reg <= 1'b0;
    end else begin
      r_valid_reg <= l_valid_reg;
    end
  end

  always @(posedge clk) begin
    r_client_reg <= l_client_reg;
    r_respond_reg <= l_respond;
    r_lock_granted_reg <= l_lock_take || l_alloc;
    r_alloc_reg <= l_alloc;
    r_writeback_reg <= l_valid_reg && l_writeback;
    r_cfg_write_reg <= l_valid_reg && l_cfg_write;
    r_from_sram_reg <= l_sram_read;
    r_rec_bit_reg <= l_rec_bit;
    r_conn_reg <= l_conn_reg;
    r_gen_reg <= l_gen_reg;
    r_data_reg <= l_rec_bit ? {{(DATA_W - RSP_W) {1'b0}}, l_data_reg[RSP_W-1:0]} : l_data_reg;
    r_line_reg <= l_line;
    r_evict_reg <= l_evict;
    r_evict_tag_reg <= victim_tag;
    r_cache_forward_reg <= l_cache_hazard;
    r_sram_forward_reg <= l_sram_hazard;
    if (l_cache_hazard) begin
      cache_forward_data_reg <= cache_wdata;
    end
    if (l_sram_hazard) begin
      sram_forward_data_reg <= evict_data;
    end
  end

  assign cache_data = r_cache_forward_reg ? cache_forward_data_reg : cache_rdata;
  assign sram_raw = r_rec_bit_reg ? {{(RECORD_W - RSP_W) {1'b0}}, rsp_rdata} : req_rdata;
  assign sram_data = r_sram_forward_reg ? sram_forward_data_reg : sram_raw;

  assign generation_match = (gen_rdata == r_gen_reg);

  always @* begin
    r_undo = r_valid_reg && r_lock_granted_reg && !generation_match;
  end

  // Writes
  assign cache_write = r_valid_reg && (r_alloc_reg || r_writeback_reg);
  assign cache_wdata = r_alloc_reg ? sram_data : r_data_reg[RECORD_W-1:0];
  assign evict_write = r_valid_reg && r_evict_reg;
  assign evict_rec_bit = r_evict_tag_reg[TAG_W-1];
  assign evict_conn = r_evict_tag_reg[CONN_W-1:0];
  assign evict_data = cache_data;

  // Response
  assign rsp_data = {{(DATA_W - RECORD_W) {1'b0}}, r_from_sram_reg ? sram_data : cache_data};

  // ==========================================================================
  // CONFIGURATION SNAPSHOTS
  // ==========================================================================

  wire [CLIENT_COUNT-1:0] config_push;
  wire [    DATA_W-1:0] config_data;
  wire                  config_mismatch;

  vtr_ctx_config #(
      .CONN_COUNT  (CONN_COUNT),
      .CLIENT_COUNT(CLIENT_COUNT),
      .CONN_W      (CONN_W)
  ) u_config (
      .clk           (clk),
      .rst           (rst),
      .init_done     (init_done_reg),
      .init_index    (init_index_reg),
      .s_read_request(class_config),
      .s_read_conn   (s_req_conn),
      .s_read_gen    (s_req_gen),
      .read_grant    (config_grant),
      .write_pending (l_valid_reg && l_cfg_write),
      .write_valid   (r_valid_reg && r_cfg_write_reg),
      .write_conn    (r_conn_reg),
      .write_data    (r_data_reg),
      .m_push        (config_push),
      .m_data        (config_data),
      .m_mismatch    (config_mismatch)
  );

  // RESPONSE FIFOS
  // A client's two kinds of answer never meet in one cycle, because its
  // port takes one request a cycle and both pipelines are equally long.
  wire [CLIENT_COUNT-1:0] record_push;

  genvar client;
  generate
    for (client = 0; client < CLIENT_COUNT; client = client + 1) begin : g_client
      localparam [CLIENT_W-1:0] INDEX = client;

      wire [DATA_W:0] push_data = config_push[client] ? {config_mismatch, config_data} :
          {!generation_match, rsp_data};

      assign record_push[client] = r_valid_reg && r_respond_reg && (r_client_reg == INDEX);
      assign rsp_push[client] = record_push[client] || config_push[client];
      assign rsp_pop[client] = m_rsp_valid[client] && m_rsp_ready[client];

      vtr_fifo #(
          .WIDTH  (DATA_W + 1),
          .DEPTH  (RESP_DEPTH),
          .STORAGE("FLOP")
      ) u_rsp_fifo (
          .clk        (clk),
          .rst        (rst),
          .s_valid    (rsp_push[client]),
          .s_ready    (),
          .s_data     (push_data),
          .m_valid    (m_rsp_valid[client]),
          .m_ready    (m_rsp_ready[client]),
          .m_data     ({m_rsp_mismatch[client], m_rsp_data[client*DATA_W+:DATA_W]}),
          .count      (),
          .almost_full()
      );
    end
  endgenerate

  // ==========================================================================
  // PARKING
  // ==========================================================================

  // An undo frees a lock taken one cycle earlier, so the only lock that can
  // be waiting on it is one parking in that same cycle, which is woken at
  // once. A slot parked on a full cache is woken by any unlock.
  reg [CLIENT_COUNT-1:0] wake;

  always @* begin
    for (c = 0; c < CLIENT_COUNT; c = c + 1) begin
      wake[c] = (park_any_reg[c] && (l_unlock || r_undo)) ||
          (l_unlock && (park_rec_reg[c][1] == l_rec_bit) && (park_conn_reg[c] == l_conn_reg));
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      park_valid_reg <= {CLIENT_COUNT{1'b0}};
      park_wake_reg  <= {CLIENT_COUNT{1'b0}};
      park_any_reg   <= {CLIENT_COUNT{1'b0}};
    end else begin
      for (c = 0; c < CLIENT_COUNT; c = c + 1) begin
        if (l_park && (l_client_reg == c[CLIENT_W-1:0])) begin
          park_valid_reg[c] <= 1'b1;
          park_any_reg[c] <= !hit;
          park_wake_reg[c]  <= r_undo && (!hit || ((r_rec_bit_reg == l_rec_bit) &&
              (r_conn_reg == l_conn_reg)));
        end else if (grant[c] && grant_parked) begin
          park_valid_reg[c] <= 1'b0;
          park_wake_reg[c]  <= 1'b0;
        end else if (park_valid_reg[c] && wake[c]) begin
          park_wake_reg[c] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < CLIENT_COUNT; c = c + 1) begin
      if (l_park && (l_client_reg == c[CLIENT_W-1:0])) begin
        park_rec_reg[c]  <= l_rec_reg;
        park_conn_reg[c] <= l_conn_reg;
        park_gen_reg[c]  <= l_gen_reg;
      end
    end
  end

endmodule
