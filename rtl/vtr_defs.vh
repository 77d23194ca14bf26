// Shared definitions for every Vettore-RNIC unit.
`ifndef VTR_DEFS_VH
`define VTR_DEFS_VH

// ============================================================================
// SIZES
// ============================================================================

`define VTR_CONN_MAX            4096
`define VTR_CONN_IDX_W          12      // local connection index
`define VTR_CONN_NUM_W          24      // connection number on the wire
`define VTR_GEN_W               8       // generation carried with every operation
`define VTR_PSN_W               24
`define VTR_PSN_HALF            24'h800000
`define VTR_WINDOW              64
`define VTR_WINDOW_W            7       // holds 0 to 64
`define VTR_BITMAP_W            64
`define VTR_MSG_ID_W            32
`define VTR_MSG_SEQ_W           16      // transmit message, send and read sequences
`define VTR_LEN_W               32
`define VTR_KEY_W               32
`define VTR_ADDR_W              64
`define VTR_PD_W                16
`define VTR_CREDIT_W            7       // descriptor credit, 1 to 64
`define VTR_TAG_MAX             128
`define VTR_TAG_W               7
`define VTR_TAG_RSVD_DESC       2       // tags held back for descriptor fetch
`define VTR_TAG_RSVD_WALK       2       // tags held back for page walks

`define VTR_REGION_COUNT        1024
`define VTR_REGION_W            10
`define VTR_TLB_ENTRIES         256
`define VTR_CACHE_LINES         64
`define VTR_CQ_COUNT            1024
`define VTR_CQ_W                10
`define VTR_VECTOR_COUNT        64
`define VTR_VECTOR_W            6
`define VTR_SEND_DESC_COUNT     2048
`define VTR_READ_WORK_COUNT     1024
`define VTR_RECV_DESC_COUNT     1024
`define VTR_GAP_BANKS           8
`define VTR_GAP_RANGES_MAX      8
`define VTR_HASH_WAYS           4
`define VTR_INGRESS_BYTES       32768
`define VTR_STAGING_BYTES       49152

// Pacing wheels
`define VTR_FINE_SLOTS          4096
`define VTR_FINE_SLOT_W         12
`define VTR_FINE_SLOT_CYCLES    8
`define VTR_COARSE_SLOTS        4096
`define VTR_COARSE_SLOT_CYCLES  32768
`define VTR_RATE_W              32      // bytes per cycle, 8.24 fixed point
`define VTR_RATE_FRAC_W         24
`define VTR_TIME_W              48      // departure time, 40.8 cycles
`define VTR_TIME_FRAC_W         8
`define VTR_RELEASE_TOL_CYCLES  16      // 48 ns at 333 MHz

// Congestion control
`define VTR_RATE_FLOOR          62915   // 10 Mb/s in bytes per cycle, 8.24

// Retransmission timers
`define VTR_TICK_CYCLES         333
`define VTR_NEAR_SLOTS          2048
`define VTR_FAR_SLOTS           1024
`define VTR_FAR_SLOT_TICKS      1024
`define VTR_RTO_W               20      // ticks of 999 ns
`define VTR_RTO_MIN_TICKS       8       // 8 us
`define VTR_RTO_MAX_TICKS       1001001 // 1 s
`define VTR_PROBE_SHIFT         2       // tail-loss probe after a quarter of the RTO
`define VTR_ARM_COUNT_W         4
`define VTR_RETRY_W             4
`define VTR_TICK_W              21      // wheel span 2^20 ticks plus one bit
`define VTR_REORDER_ALLOWANCE   3

// Host bus
`define VTR_AXI_DATA_W          512
`define VTR_AXI_STRB_W          64
`define VTR_AXI_ADDR_W          64
`define VTR_AXI_ID_W            8
`define VTR_AXIL_DATA_W         32
`define VTR_AXIL_ADDR_W         16
`define VTR_AXIS_DATA_W         512
`define VTR_AXIS_KEEP_W         64
`define VTR_BEAT_BYTES          64
`define VTR_BEAT_OFS_W          6
`define VTR_READ_MAX_BYTES      256     // one payload read, one tag
`define VTR_PAGE_4K_SHIFT       12

// AXI response codes
`define VTR_RESP_OKAY           2'b00
`define VTR_RESP_SLVERR         2'b10
`define VTR_RESP_DECERR         2'b11

// ============================================================================
// WIRE FORMAT
// ============================================================================

// Ethernet II, byte offsets in the frame
`define VTR_ETH_DST_OFS         0
`define VTR_ETH_SRC_OFS         6
`define VTR_ETH_TYPE_OFS        12
`define VTR_ETH_HDR_BYTES       14
`define VTR_ETHERTYPE_IPV4      16'h0800
`define VTR_ETHERTYPE_IPV6      16'h86DD

// IPv4, offsets in the frame
`define VTR_IP4_OFS             14
`define VTR_IP4_HDR_BYTES       20
`define VTR_IP4_VER_IHL         8'h45
`define VTR_IP4_TOS_OFS         15
`define VTR_IP4_TOTLEN_OFS      16
`define VTR_IP4_ID_OFS          18
`define VTR_IP4_FRAG_OFS        20
`define VTR_IP4_TTL_OFS         22
`define VTR_IP4_PROTO_OFS       23
`define VTR_IP4_CSUM_OFS        24
`define VTR_IP4_SRC_OFS         26
`define VTR_IP4_DST_OFS         30
`define VTR_IP4_FLAGS_DF        16'h4000
`define VTR_IP_TTL              8'd64
`define VTR_IP_PROTO_UDP        8'd17

// IPv6, offsets in the frame
`define VTR_IP6_OFS             14
`define VTR_IP6_HDR_BYTES       40
`define VTR_IP6_PAYLEN_OFS      18
`define VTR_IP6_NEXT_OFS        20
`define VTR_IP6_HOP_OFS         21
`define VTR_IP6_SRC_OFS         22
`define VTR_IP6_DST_OFS         38

// ECN codepoint, low two bits of the IPv4 TOS or IPv6 traffic class
`define VTR_ECN_NOT_ECT         2'b00
`define VTR_ECN_ECT0            2'b10
`define VTR_ECN_CE              2'b11

// UDP, offsets relative to the UDP header
`define VTR_UDP_HDR_BYTES       8
`define VTR_UDP_SPORT_OFS       0
`define VTR_UDP_DPORT_OFS       2
`define VTR_UDP_LEN_OFS         4
`define VTR_UDP_CSUM_OFS        6
`define VTR_UDP4_OFS            34
`define VTR_UDP6_OFS            54
`define VTR_UDP_PORT_DEFAULT    16'h12B8

// Transport header, 48 bytes, big-endian fields, offsets relative to its start
`define VTR_TH_OFS4             42
`define VTR_TH_OFS6             62
`define VTR_TH_BYTES            48
`define VTR_TH_OPCODE_OFS       0
`define VTR_TH_FLAGS_OFS        1
`define VTR_TH_SYNDROME_OFS     2
`define VTR_TH_DCONN_OFS        5       // 24 bits, byte 4 reserved
`define VTR_TH_PSN_OFS          9       // 24 bits, byte 8 reserved
`define VTR_TH_MSG_ID_OFS       12
`define VTR_TH_OFFSET_OFS       16
`define VTR_TH_MSG_LEN_OFS      20
`define VTR_TH_KEY_OFS          24
`define VTR_TH_VADDR_OFS        28
`define VTR_TH_SACK_BASE_OFS    37      // 24 bits, byte 36 reserved
`define VTR_TH_SACK_MAP_OFS     40
`define VTR_CRC_BYTES           4
`define VTR_PAYLOAD_OFS4        90
`define VTR_PAYLOAD_OFS6        110
`define VTR_OVERHEAD4           94
`define VTR_OVERHEAD6           114
`define VTR_READ_REQ_PAYLOAD    16

// Transport header as one 384-bit vector, header byte 0 in the top byte
`define VTR_TH_W                384
`define VTR_THV_OPCODE          383:376
`define VTR_THV_FLAGS           375:368
`define VTR_THV_SYNDROME        367:360
`define VTR_THV_DCONN           351:328
`define VTR_THV_PSN             319:296
`define VTR_THV_MSG_ID          295:264
`define VTR_THV_OFFSET          263:232
`define VTR_THV_MSG_LEN         231:200
`define VTR_THV_KEY             199:168
`define VTR_THV_VADDR           167:104
`define VTR_THV_SACK_BASE       95:72
`define VTR_THV_SACK_MAP        63:0

// Opcodes
`define VTR_OPC_W               8
`define VTR_OPC_SEND            8'h01
`define VTR_OPC_WRITE           8'h02
`define VTR_OPC_READ_REQ        8'h03
`define VTR_OPC_READ_RESP       8'h04
`define VTR_OPC_ACK             8'h05

// Header flags
`define VTR_FLAG_ACK_REQ        7
`define VTR_FLAG_ECN_ECHO       6
`define VTR_FLAG_SACK_VALID     5
`define VTR_FLAG_LAST           4
`define VTR_FLAG_FIRST          3

// ACK syndromes
`define VTR_SYN_W               8
`define VTR_SYN_OK              8'h00
`define VTR_SYN_RNR             8'h01
`define VTR_SYN_ACCESS          8'h02
`define VTR_SYN_INVALID         8'h03

// MTU codes, programmed per connection
`define VTR_MTU_W               2
`define VTR_MTU_1K              2'd0
`define VTR_MTU_2K              2'd1
`define VTR_MTU_4K              2'd2

// ============================================================================
// HOST MEMORY RECORDS (little-endian)
// ============================================================================

// Send descriptor, 64 bytes
`define VTR_SDESC_BYTES         64
`define VTR_SDESC_W             512
`define VTR_SDESC_OPCODE        7:0
`define VTR_SDESC_FLAGS         15:8
`define VTR_SDESC_LENGTH        63:32
`define VTR_SDESC_WR_ID         127:64
`define VTR_SDESC_LADDR         191:128
`define VTR_SDESC_LKEY          223:192
`define VTR_SDESC_RKEY          255:224
`define VTR_SDESC_RADDR         319:256
`define VTR_SDESC_OP_SEND       8'h01
`define VTR_SDESC_OP_WRITE      8'h02
`define VTR_SDESC_OP_READ       8'h03
`define VTR_SDESC_FLAG_SIGNALED 0
`define VTR_SDESC_FLAG_SOLICIT  1

// Send descriptor class, decoded when the descriptor is fetched
`define VTR_SCLASS_W            3
`define VTR_SCLASS_READ         0
`define VTR_SCLASS_SEND         1
`define VTR_SCLASS_MALFORMED    2

// Responder read work item as held on chip
`define VTR_RWORK_W             240
`define VTR_RWORK_READ_SEQ      15:0
`define VTR_RWORK_KEY           47:16
`define VTR_RWORK_VADDR         111:48
`define VTR_RWORK_LEN           143:112
`define VTR_RWORK_SINK_KEY      175:144
`define VTR_RWORK_SINK_VADDR    239:176

// Engine operations on the work-queue fetch's take pipeline
`define VTR_TAKE_OP_W           3
`define VTR_TAKE_OP_CREATE      3'd0
`define VTR_TAKE_OP_HOLD        3'd1
`define VTR_TAKE_OP_APPEND      3'd2
`define VTR_TAKE_OP_ACTIVATE    3'd3
`define VTR_TAKE_OP_POP_SEND    3'd4
`define VTR_TAKE_OP_POP_READ    3'd5

// Receive descriptor, 32 bytes
`define VTR_RDESC_BYTES         32
`define VTR_RDESC_W             256
`define VTR_RDESC_WR_ID         63:0
`define VTR_RDESC_ADDR          127:64
`define VTR_RDESC_KEY           159:128
`define VTR_RDESC_LENGTH        191:160

// Completion queue entry, 32 bytes
`define VTR_CQE_BYTES           32
`define VTR_CQE_W               256
`define VTR_CQE_WR_ID           63:0
`define VTR_CQE_BYTE_COUNT      95:64
`define VTR_CQE_CONN            127:96
`define VTR_CQE_MSG_ID          159:128
`define VTR_CQE_OPCODE          167:160
`define VTR_CQE_STATUS          175:168
`define VTR_CQE_FLAGS           191:184
`define VTR_CQE_PHASE_BIT       191
`define VTR_CQE_OP_SEND         8'h01
`define VTR_CQE_OP_WRITE        8'h02
`define VTR_CQE_OP_READ         8'h03
`define VTR_CQE_OP_RECV         8'h81

// Completion status
`define VTR_ST_W                8
`define VTR_ST_SUCCESS          8'h00
`define VTR_ST_LOCAL_ACCESS     8'h01
`define VTR_ST_REMOTE_ACCESS    8'h02
`define VTR_ST_REMOTE_INVALID   8'h03
`define VTR_ST_RETRY_EXCEEDED   8'h04
`define VTR_ST_FLUSHED          8'h05
`define VTR_ST_HOST_ERROR       8'h06
`define VTR_ST_LENGTH           8'h07

// Page-table entry, 8 bytes: bit 0 present, bits 63:12 page frame address
`define VTR_PTE_BYTES           8
`define VTR_PTE_PRESENT         0

// Page size codes
`define VTR_PAGE_W              2
`define VTR_PAGE_4K             2'd0
`define VTR_PAGE_64K            2'd1
`define VTR_PAGE_2M             2'd2

// Region access rights
`define VTR_ACC_W               4
`define VTR_ACC_LOCAL_READ      0
`define VTR_ACC_LOCAL_WRITE     1
`define VTR_ACC_REMOTE_READ     2
`define VTR_ACC_REMOTE_WRITE    3

// A key is the region index in bits 9:0 and a software tag in bits 31:10
`define VTR_KEY_INDEX           9:0

// ============================================================================
// CONNECTION RECORDS
// ============================================================================

// Connection state
`define VTR_CS_W                2
`define VTR_CS_FREE             2'd0
`define VTR_CS_READY            2'd1
`define VTR_CS_ERROR            2'd2
`define VTR_CS_DRAIN            2'd3

// Retransmission mode
`define VTR_RTX_PREEMPT         1'b0
`define VTR_RTX_WAIT            1'b1

// Configuration record, written only by commands
`define VTR_CFG_W               512
`define VTR_CFG_STATE           1:0
`define VTR_CFG_GEN             9:2
`define VTR_CFG_MTU             11:10
`define VTR_CFG_RTX_MODE        12
`define VTR_CFG_IPV6            13
`define VTR_CFG_LOCAL_CONN      39:16
`define VTR_CFG_REMOTE_CONN     63:40
`define VTR_CFG_REMOTE_MAC      111:64
`define VTR_CFG_UDP_SPORT       127:112
`define VTR_CFG_REMOTE_IP       255:128 // IPv4 in bits 159:128
`define VTR_CFG_PD              271:256
`define VTR_CFG_SEND_CQ         281:272
`define VTR_CFG_RECV_CQ         291:282
`define VTR_CFG_SQ_LOG          295:292
`define VTR_CFG_RQ_LOG          299:296
`define VTR_CFG_SQ_BASE         363:300
`define VTR_CFG_RQ_BASE         427:364
`define VTR_CFG_RTO_INIT        447:428

// Requester record, owned by the packet builder and the ACK engine
`define VTR_REQ_W               448
`define VTR_REQ_NEXT_PSN        23:0
`define VTR_REQ_UNA_PSN         47:24
`define VTR_REQ_HIGH_SACK       71:48
`define VTR_REQ_MSG_START       135:72
`define VTR_REQ_HOLES           199:136
`define VTR_REQ_RETRANSMITTED   263:200
`define VTR_REQ_TX_MSG_SEQ      279:264 // next transmit message sequence
`define VTR_REQ_UNA_MSG_SEQ     295:280 // sequence of the message holding una
`define VTR_REQ_CUR_OFFSET      327:296 // byte offset in the current message
`define VTR_REQ_SEND_SEQ        343:328 // next receive sequence at the peer
`define VTR_REQ_READ_SEQ        359:344 // next read sequence
`define VTR_REQ_READ_DONE       375:360 // reads completed
`define VTR_REQ_RETRY           379:376
`define VTR_REQ_RNR_WAIT        380
`define VTR_REQ_CUR_VALID       381
`define VTR_REQ_CUR_RTX         382     // current packet is a retransmission
`define VTR_REQ_RETIRE_SEQ      398:383 // sequence of the oldest unretired message
`define VTR_REQ_FAULTED         399     // moved to error by the ACK engine
`define VTR_REQ_HIGH_VALID      400     // HIGH_SACK was named by a SACK inside [una, next)

// Responder record, owned by the receive path and the ACK engine
`define VTR_RSP_W               320
`define VTR_RSP_PLACED_PSN      23:0    // all earlier PSNs have their B responses
`define VTR_RSP_PLACED_MAP      87:24   // placed PSNs at and above it
`define VTR_RSP_MSG_END         151:88  // last packet of a SEND or READ_RESPONSE
`define VTR_RSP_READ_REQ        215:152 // READ_REQUEST
`define VTR_RSP_RECV_SEQ        231:216 // next receive sequence to complete
`define VTR_RSP_READ_DONE       247:232 // read responses completed
`define VTR_RSP_COALESCE        255:248
`define VTR_RSP_ECN_SEEN        256
`define VTR_RSP_ACK_QUEUED      257
`define VTR_RSP_NAK_SYNDROME    265:258
`define VTR_RSP_NAK_PSN         289:266

// ============================================================================
// UNIT INTERFACES
// ============================================================================

// Wake-up causes, to the pacer
`define VTR_WAKE_W              3
`define VTR_WAKE_DOORBELL       3'd0
`define VTR_WAKE_READ_REQ       3'd1
`define VTR_WAKE_HOLE           3'd2
`define VTR_WAKE_WINDOW         3'd3
`define VTR_WAKE_TIMEOUT        3'd4
`define VTR_WAKE_RNR            3'd5

// Gap tracker verdicts
`define VTR_VERDICT_W           2
`define VTR_VERDICT_ACCEPT      2'd0
`define VTR_VERDICT_DUPLICATE   2'd1
`define VTR_VERDICT_WINDOW      2'd2
`define VTR_VERDICT_NO_RANGE    2'd3

// Context store operations
`define VTR_CTX_OP_W            2
`define VTR_CTX_OP_SNAPSHOT     2'd0
`define VTR_CTX_OP_LOCK         2'd1
`define VTR_CTX_OP_WRITEBACK    2'd2
`define VTR_CTX_OP_RELEASE      2'd3
`define VTR_CTX_REC_W           2
`define VTR_CTX_REC_CFG         2'd0
`define VTR_CTX_REC_REQ         2'd1
`define VTR_CTX_REC_RSP         2'd2
`define VTR_CTX_LOCK_CYCLES     16

// Host port clients
`define VTR_RD_CLIENT_W         2
`define VTR_RD_CLIENT_DESC      2'd0
`define VTR_RD_CLIENT_PAYLOAD   2'd1
`define VTR_RD_CLIENT_WALK      2'd2
`define VTR_WR_CLIENT_W         2
`define VTR_WR_CLIENT_PLACE     2'd0
`define VTR_WR_CLIENT_CQE       2'd1
`define VTR_WR_CLIENT_MSIX      2'd2
`define VTR_AXI_WID_PLACE       8'h00
`define VTR_AXI_WID_CQE         8'h01
`define VTR_AXI_WID_MSIX        8'h02

// Receive drop causes, one statistics counter each
`define VTR_DROP_W              5
`define VTR_DROP_MAC_ERROR      5'd0
`define VTR_DROP_ETHERTYPE      5'd1
`define VTR_DROP_DST_MAC        5'd2
`define VTR_DROP_IP_HEADER      5'd3
`define VTR_DROP_IP_CSUM        5'd4
`define VTR_DROP_DST_IP         5'd5
`define VTR_DROP_UDP_PORT       5'd6
`define VTR_DROP_UDP_CSUM       5'd7
`define VTR_DROP_LENGTH         5'd8
`define VTR_DROP_CRC            5'd9
`define VTR_DROP_OPCODE         5'd10
`define VTR_DROP_UNKNOWN_CONN   5'd11
`define VTR_DROP_SRC_MISMATCH   5'd12
`define VTR_DROP_NOT_READY      5'd13
`define VTR_DROP_WINDOW         5'd14
`define VTR_DROP_DUPLICATE      5'd15
`define VTR_DROP_NO_RANGE       5'd16
`define VTR_DROP_RNR            5'd17
`define VTR_DROP_ACCESS         5'd18
`define VTR_DROP_INVALID        5'd19
`define VTR_DROP_OVERFLOW       5'd20
`define VTR_DROP_CAUSES         21

`endif
