// Fine and coarse timing wheels that release each connection at its cycle.
module vtr_pacer_wheel #(
    parameter CONN_COUNT = 4096,
    parameter CONN_W     = $clog2(CONN_COUNT)  // derived
) (
    input  wire              clk,
    input  wire              rst,
    output wire              init_done,
    input  wire [      39:0] now,
    input  wire              s_insert_valid,
    output wire              s_insert_ready,
    input  wire [CONN_W-1:0] s_insert_conn,
    input  wire [      39:0] s_insert_due,
    output wire              m_due_valid,
    input  wire              m_due_ready,
    output wire [CONN_W-1:0] m_due_conn
);

  localparam SLOTS = 4096;
  localparam SLOT_W = 12;
  localparam HALF_W = 11;  // a cascade pass starts every 2,048 fine slots
  localparam SLOT_NUM_W = 37;  // cycle count without its three slot bits
  localparam DUE_SLOT_W = 29;  // slot bits of a 32-bit due cycle
  localparam HEAD_W = 1 + CONN_W;
  localparam CHAIN_W = 2 + CONN_W;  // valid, second entry valid, head
  localparam CHAINS = 2;
  localparam FINE_W = 1 + CHAINS * CHAIN_W;  // chain of the next insert, two chains
  localparam LINK_W = 2 + CONN_W + SLOT_W + 3;
  localparam QUEUE_COUNT = 8;
  localparam QUEUE_DEPTH = 8;
  localparam QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam QUEUE_W = CONN_W + 32;
  localparam [SLOT_NUM_W-1:0] LEAD_SLOTS = 2;  // slots read out ahead of the open one

  // Operation kinds of the main pipeline, one issued per cycle
  localparam [3:0] OP_NONE = 4'd0;
  localparam [3:0] OP_FINE_LINK = 4'd1;
  localparam [3:0] OP_INS_FINE = 4'd2;
  localparam [3:0] OP_INS_COARSE = 4'd3;
  localparam [3:0] OP_INS_HOLD = 4'd4;
  localparam [3:0] OP_INS_DIRECT = 4'd5;
  localparam [3:0] OP_CASCADE_HEAD = 4'd6;
  localparam [3:0] OP_CASCADE_HOLD = 4'd7;
  localparam [3:0] OP_CASCADE_LINK = 4'd8;

  integer i;

  // INITIALIZATION SWEEP
  reg [SLOT_W:0] sweep_reg;
  reg init_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      sweep_reg     <= {(SLOT_W + 1) {1'b0}};
      init_done_reg <= 1'b0;
    end else if (!init_done_reg) begin
      sweep_reg <= sweep_reg + 1'b1;
      if (sweep_reg == SLOTS - 1) begin
        init_done_reg <= 1'b1;
      end
    end
  end

  assign init_done = init_done_reg;

  // STATE
  reg [SLOT_NUM_W-1:0] cursor_reg;  // last fine slot read out
  reg head_valid_reg;  // fine head read in flight
  reg [SLOT_W-1:0] head_slot_reg;
  reg [DUE_SLOT_W-1:0] head_due_reg;
  reg next_valid_reg;  // heads of the next slot to walk
  reg [CHAINS*CHAIN_W-1:0] next_chains_reg;
  reg [DUE_SLOT_W-1:0] next_due_reg;
  reg [CHAINS-1:0] walk_valid_reg;  // unread entry in the chain
  reg [CHAINS-1:0] walk_more_reg;  // and one after it
  reg [CHAINS*CONN_W-1:0] walk_cur_reg;
  reg [DUE_SLOT_W-1:0] walk_due_reg;
  reg cascade_active_reg;
  reg cascade_fetched_reg;
  reg cascade_coarse_reg;  // pass over a coarse slot, else over the hold list
  reg [SLOT_W-1:0] cascade_slot_reg;
  reg cascade_walk_reg;
  reg [CONN_W-1:0] cascade_cur_reg;
  reg move_valid_reg;
  reg [CONN_W-1:0] move_conn_reg;
  reg [SLOT_W-1:0] move_sub_reg;
  reg [2:0] move_offset_reg;
  reg move_to_hold_reg;
  reg hold_valid_reg;  // second-half entries of the next coarse slot
  reg [CONN_W-1:0] hold_conn_reg;

  // EXECUTE STAGE
  reg x_valid_reg;
  reg [3:0] x_op_reg;
  reg [CONN_W-1:0] x_conn_reg;
  reg x_chain_reg;
  reg x_more_reg;
  reg [SLOT_W-1:0] x_slot_reg;
  reg [SLOT_W-1:0] x_sub_reg;
  reg [2:0] x_offset_reg;
  reg [31:0] x_due_reg;

  // RAMS
  reg fine_we;
  reg [SLOT_W-1:0] fine_waddr;
  reg [FINE_W-1:0] fine_wdata;
  reg fine_re;
  reg [SLOT_W-1:0] fine_raddr;
  wire [FINE_W-1:0] fine_rdata;
  reg coarse_we;
  reg [SLOT_W-1:0] coarse_waddr;
  reg [HEAD_W-1:0] coarse_wdata;
  reg coarse_re;
  reg [SLOT_W-1:0] coarse_raddr;
  wire [HEAD_W-1:0] coarse_rdata;
  reg link_we;
  reg [CONN_W-1:0] link_waddr;
  reg [LINK_W-1:0] link_wdata;
  reg link_re;
  reg [CONN_W-1:0] link_raddr;
  wire [LINK_W-1:0] link_rdata;

  vtr_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(FINE_W)
  ) u_fine_head (
      .clk  (clk),
      .rst  (rst),
      .we   (fine_we),
      .waddr(fine_waddr),
      .wdata(fine_wdata),
      .re   (fine_re),
      .raddr(fine_raddr),
      .rdata(fine_rdata)
  );

  vtr_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(HEAD_W)
  ) u_coarse_head (
      .clk  (clk),
      .rst  (rst),
      .we   (coarse_we),
      .waddr(coarse_waddr),
      .wdata(coarse_wdata),
      .re   (coarse_re),
      .raddr(coarse_raddr),
      .rdata(coarse_rdata)
  );

  vtr_ram_1r1w #(
      .DEPTH(CONN_COUNT),
      .WIDTH(LINK_W)
  ) u_link (
      .clk  (clk),
      .rst  (rst),
      .we   (link_we),
      .waddr(link_waddr),
      .wdata(link_wdata),
      .re   (link_re),
      .raddr(link_raddr),
      .rdata(link_rdata)
  );

  // HEAD FORWARDING
  // A head read issued in the cycle of a write to the same slot returns the
  // old head, so the last write of each head RAM is kept for one cycle.
  reg fine_fwd_valid_reg;
  reg [SLOT_W-1:0] fine_fwd_addr_reg;
  reg [FINE_W-1:0] fine_fwd_data_reg;
  reg coarse_fwd_valid_reg;
  reg [SLOT_W-1:0] coarse_fwd_addr_reg;
  reg [HEAD_W-1:0] coarse_fwd_data_reg;
  wire [SLOT_W-1:0] fine_read_slot;
  wire [FINE_W-1:0] fine_head;
  wire [HEAD_W-1:0] coarse_head;
  wire fine_insert_chain;
  wire [CHAIN_W-1:0] fine_chain0;
  wire [CHAIN_W-1:0] fine_chain1;

  // The fine head RAM is read by the slot read and by fine inserts, never
  // both in one cycle.
  assign fine_read_slot = head_valid_reg ? head_slot_reg : x_slot_reg;
  assign fine_head = (fine_fwd_valid_reg && fine_fwd_addr_reg == fine_read_slot) ?
      fine_fwd_data_reg : fine_rdata;
  assign coarse_head = (coarse_fwd_valid_reg && coarse_fwd_addr_reg == x_slot_reg) ?
      coarse_fwd_data_reg : coarse_rdata;
  assign {fine_insert_chain, fine_chain1, fine_chain0} = fine_head;

  always @(posedge clk) begin
    if (rst) begin
      fine_fwd_valid_reg   <= 1'b0;
      coarse_fwd_valid_reg <= 1'b0;
    end else begin
      fine_fwd_valid_reg   <= fine_we;
      coarse_fwd_valid_reg <= coarse_we;
    end
    fine_fwd_addr_reg   <= fine_waddr;
    fine_fwd_data_reg   <= fine_wdata;
    coarse_fwd_addr_reg <= coarse_waddr;
    coarse_fwd_data_reg <= coarse_wdata;
  end

  // RELEASE QUEUES
  // One queue per cycle within a slot, so an entry due at cycle 1 never waits
  // behind one due at cycle 7 of the same slot.
  wire [QUEUE_COUNT-1:0] queue_in_ready;
  wire [QUEUE_COUNT-1:0] queue_valid;
  wire [QUEUE_COUNT*QUEUE_W-1:0] queue_data;
  wire [QUEUE_COUNT*QUEUE_COUNT_W-1:0] queue_count;
  reg [QUEUE_COUNT-1:0] queue_push;
  reg [QUEUE_COUNT-1:0] queue_pop;
  reg [QUEUE_W-1:0] push_data;
  reg queue_space;

  genvar queue;
  generate
    for (queue = 0; queue < QUEUE_COUNT; queue = queue + 1) begin : g_queue
      wire almost_full_unused;

      vtr_fifo #(
          .WIDTH  (QUEUE_W),
          .DEPTH  (QUEUE_DEPTH),
          .STORAGE("FLOP")
      ) u_queue (
          .clk        (clk),
          .rst        (rst),
          .s_valid    (queue_push[queue]),
          .s_ready    (queue_in_ready[queue]),
          .s_data     (push_data),
          .m_valid    (queue_valid[queue]),
          .m_ready    (queue_pop[queue]),
          .m_data     (queue_data[queue*QUEUE_W+:QUEUE_W]),
          .count      (queue_count[queue*QUEUE_COUNT_W+:QUEUE_COUNT_W]),
          .almost_full(almost_full_unused)
      );
    end
  endgenerate

  // A pushing operation is issued only while every queue has two free
  // places, because the operation ahead of it may push in the same cycle.
  always @* begin
    queue_space = 1'b1;
    for (i = 0; i < QUEUE_COUNT; i = i + 1) begin
      if (queue_count[i*QUEUE_COUNT_W+:QUEUE_COUNT_W] > QUEUE_DEPTH - 2) begin
        queue_space = 1'b0;
      end
    end
  end

  // DUE SELECTION
  // The due head that has waited longest is picked, by a tree over the
  // queues. Waits are compared saturated to AGE_W bits, because entries of
  // several slots share a queue and a wait can exceed one slot.
  localparam AGE_W = 8;
  localparam KEY_W = 1 + AGE_W;  // due, wait

  reg [QUEUE_COUNT*KEY_W-1:0] tree_key;
  reg [QUEUE_COUNT*3-1:0] tree_index;
  reg [31:0] head_wait;
  reg [2:0] pick;
  reg pick_valid;
  wire [31:0] next_cycle;
  integer step;

  // Entries are picked one cycle ahead, into the release register, so the
  // release is offered in its due cycle.
  assign next_cycle = now[31:0] + 1'b1;

  always @* begin
    for (i = 0; i < QUEUE_COUNT; i = i + 1) begin
      head_wait = next_cycle - queue_data[i*QUEUE_W+CONN_W+:32];
      tree_key[i*KEY_W+AGE_W] = queue_valid[i] && !head_wait[31];
      tree_key[i*KEY_W+:AGE_W] = (|head_wait[31:AGE_W]) ? {AGE_W{1'b1}} : head_wait[AGE_W-1:0];
      tree_index[i*3+:3] = i[2:0];
    end
    for (step = 1; step < QUEUE_COUNT; step = step * 2) begin
      for (i = 0; i < QUEUE_COUNT; i = i + 2 * step) begin
        if (tree_key[(i+step)*KEY_W+:KEY_W] > tree_key[i*KEY_W+:KEY_W]) begin
          tree_key[i*KEY_W+:KEY_W] = tree_key[(i+step)*KEY_W+:KEY_W];
          tree_index[i*3+:3] = tree_index[(i+step)*3+:3];
        end
      end
    end
    pick = tree_index[2:0];
    pick_valid = tree_key[AGE_W];
    queue_pop = {QUEUE_COUNT{1'b0}};
    queue_pop[pick] = pick_valid && m_due_ready;
  end

  assign m_due_valid = pick_valid;
  assign m_due_conn  = queue_data[pick*QUEUE_W+:CONN_W];

  // INSERT CLASSIFICATION
  // A slot ahead of the cursor and inside the fine span goes to the fine
  // wheel, a later one to the coarse wheel. The next coarse slot takes no
  // insert once its pass has begun, and its late half goes to the hold list.
  wire [SLOT_NUM_W-1:0] insert_slot;
  wire [SLOT_NUM_W-1:0] insert_distance;
  wire insert_direct;
  wire insert_fine;
  wire insert_hold;
  wire [SLOT_W-1:0] next_coarse;
  reg [3:0] insert_op;

  wire [SLOT_NUM_W-1:0] insert_due_slot;
  wire [SLOT_NUM_W-1:0] insert_due_distance;
  wire insert_defer;

  // A due insert that finds the due queues full goes to the fine slot after
  // the cursor instead. The queues drain only when the release is taken, and
  // the builder may wait for the pacer to take a report first, so a due
  // insert must never wait for queue space.
  assign insert_due_slot     = s_insert_due[39:3];
  assign insert_due_distance = insert_due_slot - cursor_reg;
  assign insert_direct       = insert_due_distance[SLOT_NUM_W-1] || (insert_due_distance == 0);
  assign insert_defer        = insert_direct && !queue_space;
  assign insert_slot         = insert_defer ? cursor_reg + 1'b1 : insert_due_slot;
  assign insert_distance     = insert_slot - cursor_reg;
  assign insert_fine         = insert_distance < SLOTS;
  assign next_coarse         = cursor_reg[2*SLOT_W-1:SLOT_W] + 1'b1;
  assign insert_hold         = (insert_slot[2*SLOT_W-1:SLOT_W] == next_coarse) && cursor_reg[HALF_W];

  always @* begin
    if (insert_direct && !insert_defer) begin
      insert_op = OP_INS_DIRECT;
    end else if (insert_fine) begin
      insert_op = OP_INS_FINE;
    end else if (insert_hold) begin
      insert_op = OP_INS_HOLD;
    end else begin
      insert_op = OP_INS_COARSE;
    end
  end

  // SLOT READ
  // The heads of the slot after the cursor are read beside the main
  // pipeline, into the next-slot register, while the current slot is still
  // being walked. The read takes the fine head port, so no fine insert is
  // issued in the same cycle.
  wire [SLOT_NUM_W-1:0] cursor_next;
  wire [SLOT_NUM_W-1:0] cursor_lead;
  wire cursor_behind;
  wire pass_boundary;
  wire walk_load;
  wire head_read;

  assign cursor_next = cursor_reg + 1'b1;
  assign cursor_lead = now[39:3] + (LEAD_SLOTS - 1'b1) - cursor_reg;
  assign cursor_behind = !cursor_lead[SLOT_NUM_W-1];
  assign pass_boundary = (cursor_next[HALF_W-1:0] == 0);

  // The cursor never moves onto a pass boundary while a pass is still open,
  // so a cascade that overruns delays releases instead of losing entries.
  assign head_read = init_done_reg && !head_valid_reg && (!next_valid_reg || walk_load) &&
      cursor_behind && !(pass_boundary && cascade_active_reg);

  // LIST WALK
  // Each fine slot holds two chains, filled in turn, and the walk reads them
  // in turn. A chain's next pointer is back from the link RAM before that
  // chain's next read, so a slot is walked at one entry a cycle with no path
  // from the RAM's output to its address. Every entry also records whether
  // its successor has one, so the last read of a slot is known when it is
  // issued and the next slot's walk starts in the following cycle.
  wire fine_chain;
  wire [CONN_W-1:0] fine_chain_cur;
  wire x_fine_link;
  wire x_cascade;
  wire can_fine_link;
  wire can_move;
  wire can_insert;
  wire can_cascade_head;
  wire can_cascade_link;
  reg [CHAINS-1:0] walk_stays;
  reg issue_valid;
  reg [3:0] issue_op;

  assign fine_chain = !walk_valid_reg[0];
  assign fine_chain_cur = walk_cur_reg[fine_chain*CONN_W+:CONN_W];
  assign x_fine_link = x_valid_reg && x_op_reg == OP_FINE_LINK;
  assign x_cascade = x_valid_reg &&
      (x_op_reg == OP_CASCADE_HEAD || x_op_reg == OP_CASCADE_HOLD || x_op_reg == OP_CASCADE_LINK);

  assign can_fine_link = (walk_valid_reg != 0) && queue_space;
  assign can_move = move_valid_reg && !(head_read && !move_to_hold_reg);
  assign can_insert = init_done_reg && s_insert_valid && !(head_read && insert_op == OP_INS_FINE);
  assign can_cascade_head = cascade_active_reg && !cascade_fetched_reg && !x_cascade;
  assign can_cascade_link = cascade_walk_reg && !x_cascade && !move_valid_reg;

  always @* begin
    issue_valid = 1'b1;
    if (can_fine_link) begin
      issue_op = OP_FINE_LINK;
    end else if (can_move) begin
      issue_op = move_to_hold_reg ? OP_INS_HOLD : OP_INS_FINE;
    end else if (can_insert) begin
      issue_op = insert_op;
    end else if (can_cascade_head) begin
      issue_op = cascade_coarse_reg ? OP_CASCADE_HEAD : OP_CASCADE_HOLD;
    end else if (can_cascade_link) begin
      issue_op = OP_CASCADE_LINK;
    end else begin
      issue_valid = 1'b0;
      issue_op    = OP_NONE;
    end
  end

  assign s_insert_ready = can_insert && !can_fine_link && !can_move;

  // A chain still has entries after this cycle when its unread entry is
  // not read now, when the entry read now has a successor, or when the entry
  // in the execute stage brings one.
  always @* begin
    for (i = 0; i < CHAINS; i = i + 1) begin
      walk_stays[i] = (walk_valid_reg[i] && !(can_fine_link && fine_chain == i[0])) ||
          (walk_valid_reg[i] && can_fine_link && fine_chain == i[0] && walk_more_reg[i]) ||
          (x_fine_link && x_chain_reg == i[0] && x_more_reg);
    end
  end

  assign walk_load = next_valid_reg && (walk_stays == 0);

  // READ PORTS
  always @* begin
    fine_re      = head_read;
    fine_raddr   = cursor_next[SLOT_W-1:0];
    coarse_re    = 1'b0;
    coarse_raddr = cascade_slot_reg;
    link_re      = 1'b0;
    link_raddr   = fine_chain_cur;
    if (issue_valid) begin
      case (issue_op)
        OP_FINE_LINK: begin
          link_re = 1'b1;
        end
        OP_INS_FINE: begin
          fine_re    = 1'b1;
          fine_raddr = can_move ? move_sub_reg : insert_slot[SLOT_W-1:0];
        end
        OP_INS_COARSE: begin
          coarse_re    = 1'b1;
          coarse_raddr = insert_slot[2*SLOT_W-1:SLOT_W];
        end
        OP_CASCADE_HEAD: begin
          coarse_re = 1'b1;
        end
        OP_CASCADE_LINK: begin
          link_re    = 1'b1;
          link_raddr = cascade_cur_reg;
        end
        default: begin
        end
      endcase
    end
  end

  // ISSUE REGISTERS
  always @(posedge clk) begin
    if (rst) begin
      x_valid_reg    <= 1'b0;
      head_valid_reg <= 1'b0;
    end else begin
      x_valid_reg    <= issue_valid;
      head_valid_reg <= head_read;
    end
    if (head_read) begin
      head_slot_reg <= cursor_next[SLOT_W-1:0];
      head_due_reg  <= cursor_next[DUE_SLOT_W-1:0];
    end
    x_op_reg <= issue_op;
    case (issue_op)
      OP_FINE_LINK: begin
        x_conn_reg  <= fine_chain_cur;
        x_chain_reg <= fine_chain;
        x_more_reg  <= walk_more_reg[fine_chain];
        x_due_reg   <= {walk_due_reg, 3'd0};
      end
      OP_INS_FINE, OP_INS_HOLD: begin
        if (can_move) begin
          x_conn_reg   <= move_conn_reg;
          x_slot_reg   <= move_sub_reg;
          x_sub_reg    <= move_sub_reg;
          x_offset_reg <= move_offset_reg;
        end else begin
          x_conn_reg   <= s_insert_conn;
          x_slot_reg   <= insert_slot[SLOT_W-1:0];
          x_sub_reg    <= insert_slot[SLOT_W-1:0];
          x_offset_reg <= s_insert_due[2:0];
        end
      end
      OP_INS_COARSE: begin
        x_conn_reg   <= s_insert_conn;
        x_slot_reg   <= insert_slot[2*SLOT_W-1:SLOT_W];
        x_sub_reg    <= insert_slot[SLOT_W-1:0];
        x_offset_reg <= s_insert_due[2:0];
      end
      OP_INS_DIRECT: begin
        x_conn_reg   <= s_insert_conn;
        x_offset_reg <= s_insert_due[2:0];
        x_due_reg    <= s_insert_due[31:0];
      end
      OP_CASCADE_HEAD: begin
        x_slot_reg <= cascade_slot_reg;
      end
      OP_CASCADE_LINK: begin
        x_conn_reg <= cascade_cur_reg;
      end
      default: begin
      end
    endcase
  end

  // EXECUTE
  wire link_next_valid;
  wire link_next_more;
  wire [CONN_W-1:0] link_next;
  wire [SLOT_W-1:0] link_sub;
  wire [2:0] link_offset;
  wire [SLOT_W-1:0] sweep_slot;

  assign {link_next_valid, link_next_more, link_next, link_sub, link_offset} = link_rdata;
  assign sweep_slot = sweep_reg[SLOT_W-1:0];

  // A slot read clears the slot in its execute cycle. No fine insert
  // executes then, because none was issued beside the read.
  always @* begin
    fine_we      = !init_done_reg;
    fine_waddr   = sweep_slot;
    fine_wdata   = {FINE_W{1'b0}};
    coarse_we    = !init_done_reg;
    coarse_waddr = sweep_slot;
    coarse_wdata = {HEAD_W{1'b0}};
    link_we      = 1'b0;
    link_waddr   = x_conn_reg;
    link_wdata   = {2'b00, {CONN_W{1'b0}}, x_sub_reg, x_offset_reg};
    queue_push   = {QUEUE_COUNT{1'b0}};
    push_data    = {x_due_reg, x_conn_reg};
    if (head_valid_reg) begin
      fine_we    = fine_chain0[CHAIN_W-1] || fine_chain1[CHAIN_W-1];
      fine_waddr = head_slot_reg;
    end
    if (x_valid_reg) begin
      case (x_op_reg)
        OP_FINE_LINK: begin
          queue_push[link_offset] = 1'b1;
          push_data = {x_due_reg[31:3], link_offset, x_conn_reg};
        end
        OP_INS_FINE: begin
          fine_we    = 1'b1;
          fine_waddr = x_slot_reg;
          link_we    = 1'b1;
          if (fine_insert_chain) begin
            fine_wdata = {1'b0, 1'b1, fine_chain1[CHAIN_W-1], x_conn_reg, fine_chain0};
            link_wdata = {fine_chain1, x_sub_reg, x_offset_reg};
          end else begin
            fine_wdata = {1'b1, fine_chain1, 1'b1, fine_chain0[CHAIN_W-1], x_conn_reg};
            link_wdata = {fine_chain0, x_sub_reg, x_offset_reg};
          end
        end
        OP_INS_COARSE: begin
          coarse_we = 1'b1;
          coarse_waddr = x_slot_reg;
          coarse_wdata = {1'b1, x_conn_reg};
          link_we = 1'b1;
          link_wdata = {
            coarse_head[HEAD_W-1], 1'b0, coarse_head[CONN_W-1:0], x_sub_reg, x_offset_reg
          };
        end
        OP_INS_HOLD: begin
          link_we    = 1'b1;
          link_wdata = {hold_valid_reg, 1'b0, hold_conn_reg, x_sub_reg, x_offset_reg};
        end
        OP_INS_DIRECT: begin
          queue_push[x_offset_reg] = 1'b1;
        end
        OP_CASCADE_HEAD: begin
          coarse_we    = coarse_head[HEAD_W-1];
          coarse_waddr = x_slot_reg;
        end
        default: begin
        end
      endcase
    end
  end

  // WALK STATE
  wire move_done;

  assign move_done = issue_valid && can_move && !can_fine_link;

  always @(posedge clk) begin
    if (rst) begin
      cursor_reg          <= {SLOT_NUM_W{1'b0}};
      next_valid_reg      <= 1'b0;
      walk_valid_reg      <= {CHAINS{1'b0}};
      cascade_active_reg  <= 1'b0;
      cascade_fetched_reg <= 1'b0;
      cascade_walk_reg    <= 1'b0;
      move_valid_reg      <= 1'b0;
      hold_valid_reg      <= 1'b0;
    end else begin

      // Fine cursor and cascade start
      if (head_read) begin
        cursor_reg <= cursor_next;
        if (pass_boundary) begin
          cascade_active_reg  <= 1'b1;
          cascade_fetched_reg <= 1'b0;
          cascade_coarse_reg  <= cursor_next[HALF_W];
          cascade_slot_reg    <= cursor_next[2*SLOT_W-1:SLOT_W] + 1'b1;
        end
      end

      // Next slot, kept only when it has entries
      if (head_valid_reg && (fine_chain0[CHAIN_W-1] || fine_chain1[CHAIN_W-1])) begin
        next_valid_reg  <= 1'b1;
        next_chains_reg <= {fine_chain1, fine_chain0};
        next_due_reg    <= head_due_reg;
      end else if (walk_load) begin
        next_valid_reg <= 1'b0;
      end

      // Fine list walk
      if (can_fine_link) begin
        walk_valid_reg[fine_chain] <= 1'b0;
      end
      if (x_fine_link && x_more_reg) begin
        walk_valid_reg[x_chain_reg]              <= 1'b1;
        walk_more_reg[x_chain_reg]               <= link_next_more;
        walk_cur_reg[x_chain_reg*CONN_W+:CONN_W] <= link_next;
      end
      if (walk_load) begin
        walk_valid_reg <= {next_chains_reg[2*CHAIN_W-1], next_chains_reg[CHAIN_W-1]};
        walk_more_reg  <= {next_chains_reg[2*CHAIN_W-2], next_chains_reg[CHAIN_W-2]};
        walk_cur_reg   <= {next_chains_reg[CHAIN_W+CONN_W-1:CHAIN_W], next_chains_reg[CONN_W-1:0]};
        walk_due_reg   <= next_due_reg;
      end

      // Cascade walk
      if (x_valid_reg && x_op_reg == OP_CASCADE_HEAD) begin
        cascade_fetched_reg <= 1'b1;
        cascade_walk_reg    <= coarse_head[HEAD_W-1];
        cascade_cur_reg     <= coarse_head[CONN_W-1:0];
      end else if (x_valid_reg && x_op_reg == OP_CASCADE_HOLD) begin
        cascade_fetched_reg <= 1'b1;
        cascade_walk_reg    <= hold_valid_reg;
        cascade_cur_reg     <= hold_conn_reg;
      end else if (x_valid_reg && x_op_reg == OP_CASCADE_LINK) begin
        cascade_walk_reg <= link_next_valid;
        cascade_cur_reg  <= link_next;
      end
      if (cascade_active_reg && cascade_fetched_reg && !cascade_walk_reg && !move_valid_reg &&
          !x_cascade) begin
        cascade_active_reg <= 1'b0;
      end

      // Entry moved by the cascade
      if (x_valid_reg && x_op_reg == OP_CASCADE_LINK) begin
        move_valid_reg   <= 1'b1;
        move_conn_reg    <= x_conn_reg;
        move_sub_reg     <= link_sub;
        move_offset_reg  <= link_offset;
        move_to_hold_reg <= cascade_coarse_reg && link_sub[HALF_W];
      end else if (move_done) begin
        move_valid_reg <= 1'b0;
      end

      // Hold list
      if (x_valid_reg && x_op_reg == OP_CASCADE_HOLD) begin
        hold_valid_reg <= 1'b0;
      end else if (x_valid_reg && x_op_reg == OP_INS_HOLD) begin
        hold_valid_reg <= 1'b1;
        hold_conn_reg  <= x_conn_reg;
      end
    end
  end

endmodule
