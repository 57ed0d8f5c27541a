// Shared widths, constants and packed types of the Oakham-NVMe command and data path.
package okn_pkg;

  // RELEASE SIZES
  localparam int unsigned MAX_IO_QUEUES = 128;
  localparam int unsigned MAX_CMD_TAGS = 1024;
  localparam int unsigned MAX_FETCH_TAGS = 64;
  localparam int unsigned MAX_DATA_READ_TAGS = 64;
  localparam int unsigned MAX_GROUPS = 64;
  localparam int unsigned MAX_SLOTS = 32;
  localparam int unsigned MAX_NAMESPACES = 16;
  localparam int unsigned MAX_URGENT_QUEUES = 8;
  localparam int unsigned MAX_QUEUE_ENTRIES = 4096;

  // FIELD WIDTHS
  localparam int unsigned QID_W = 8;
  localparam int unsigned QPTR_W = 12;
  localparam int unsigned DB_VALUE_W = 16;
  localparam int unsigned CMD_TAG_W = 10;
  localparam int unsigned FETCH_TAG_W = 6;
  localparam int unsigned RD_TAG_W = 6;
  localparam int unsigned GROUP_W = 6;
  localparam int unsigned VEC_W = 8;
  localparam int unsigned SLOT_W = 5;
  localparam int unsigned NS_IDX_W = 4;
  localparam int unsigned CHUNK_W = 8;
  localparam int unsigned CHUNK_BYTES_W = 13;
  localparam int unsigned XFER_W = 21;
  localparam int unsigned PAGE_IDX_W = 9;
  localparam int unsigned ROW_W = 6;
  localparam int unsigned ADMIT_W = 4;
  localparam int unsigned UNITS_W = 12;
  localparam int unsigned TIME_W = 40;
  localparam int unsigned RATE_W = 32;
  localparam int unsigned RATE_FRAC_W = 8;
  localparam int unsigned REG_VERDICT_LEAD = 3;  // admission effect trails the verdict it used
  localparam int unsigned CPL_CANCEL_LEAD = 3;  // cancel bit trails the FTL completion
  localparam int unsigned POST_HOLD_DEPTH = CPL_CANCEL_LEAD + 1;  // Write post hold, port included

  typedef logic [QID_W-1:0] qid_t;
  typedef logic [QPTR_W-1:0] qptr_t;
  typedef logic [CMD_TAG_W-1:0] cmd_tag_t;
  typedef logic [FETCH_TAG_W-1:0] fetch_tag_t;
  typedef logic [RD_TAG_W-1:0] rd_tag_t;
  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [VEC_W-1:0] vec_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [NS_IDX_W-1:0] ns_idx_t;
  typedef logic [CHUNK_W-1:0] chunk_t;
  typedef logic [CHUNK_BYTES_W-1:0] chunk_bytes_t;
  typedef logic [XFER_W-1:0] xfer_len_t;
  typedef logic [PAGE_IDX_W-1:0] page_idx_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [ADMIT_W-1:0] admit_cnt_t;
  typedef logic [UNITS_W-1:0] units_t;
  typedef logic [TIME_W-1:0] okn_time_t;

  // HOST MEMORY GEOMETRY
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned PAGE_SHIFT = 12;
  localparam int unsigned PAGE_NUM_W = 52;
  localparam int unsigned SQE_BYTES = 64;
  localparam int unsigned CQE_BYTES = 16;
  localparam int unsigned MDTS_BYTES = 1 << 20;
  localparam int unsigned MDTS_UNITS = MDTS_BYTES / 512;
  localparam int unsigned MAX_FETCH_ENTRIES = 8;
  localparam int unsigned CHUNK_BYTES = 4096;
  localparam int unsigned HOST_SPLIT_BYTES = 512;

  typedef logic [PAGE_NUM_W-1:0] page_num_t;

  // AXI4 MASTER
  localparam int unsigned AXI_ADDR_W = 64;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 8;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_BEAT_BYTES = AXI_DATA_W / 8;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_32B = 3'd5;

  // ARID[7:6] names the read source, ARID[5:0] its tag
  typedef enum logic [1:0] {
    RD_SRC_FETCH = 2'd0,
    RD_SRC_PRP   = 2'd1,
    RD_SRC_DATA  = 2'd2
  } rd_src_e;

  // AWID[3:0] is the completion queue's vector modulo 16
  localparam int unsigned AWID_W = 4;
  typedef logic [AWID_W-1:0] awid_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic [3:0]            cache;
    logic [2:0]            prot;
  } axi_ax_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } axi_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
  } axi_b_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } axi_r_t;

  // AXI4-LITE SLAVES (BAR0 and mailbox)
  localparam int unsigned AXIL_ADDR_W = 16;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned AXIL_STRB_W = AXIL_DATA_W / 8;

  typedef struct packed {
    logic [AXIL_ADDR_W-1:0] addr;
    logic [2:0]             prot;
  } axil_ax_t;

  typedef struct packed {
    logic [AXIL_DATA_W-1:0] data;
    logic [AXIL_STRB_W-1:0] strb;
  } axil_w_t;

  typedef struct packed {
    logic [AXIL_DATA_W-1:0] data;
    logic [1:0]             resp;
  } axil_r_t;

  // INTERNAL READ AND WRITE PORTS OF THE HOST MEMORY MASTER
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
    rd_tag_t               tag;
  } rd_req_t;

  typedef struct packed {
    rd_tag_t               tag;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
    logic                  discard;
  } rd_rsp_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
    awid_t                 awid;
    cmd_tag_t              tag;
  } wr_req_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } wr_beat_t;

  typedef struct packed {
    cmd_tag_t   tag;
    logic [1:0] resp;
    logic       discard;
  } wr_rsp_t;

  // NVME SUBMISSION QUEUE ENTRY, dword 0 in the low bits
  typedef struct packed {
    logic [31:0] cdw15;
    logic [31:0] cdw14;
    logic [31:0] cdw13;
    logic [31:0] cdw12;
    logic [31:0] cdw11;
    logic [31:0] cdw10;
    logic [63:0] prp2;
    logic [63:0] prp1;
    logic [63:0] mptr;
    logic [31:0] cdw3;
    logic [31:0] cdw2;
    logic [31:0] nsid;
    logic [15:0] cid;
    logic [1:0]  psdt;
    logic [3:0]  rsvd_dw0;
    logic [1:0]  fuse;
    logic [7:0]  opcode;
  } nvme_sqe_t;

  localparam logic [7:0] OPC_FLUSH = 8'h00;
  localparam logic [7:0] OPC_WRITE = 8'h01;
  localparam logic [7:0] OPC_READ = 8'h02;
  localparam logic [31:0] NSID_ALL = 32'hFFFF_FFFF;

  // NVME STATUS AND COMPLETION QUEUE ENTRY
  typedef struct packed {
    logic       dnr;
    logic       more;
    logic [1:0] crd;
    logic [2:0] sct;
    logic [7:0] sc;
  } nvme_status_t;

  localparam logic [7:0] SC_SUCCESS = 8'h00;
  localparam logic [7:0] SC_INVALID_OPCODE = 8'h01;
  localparam logic [7:0] SC_INVALID_FIELD = 8'h02;
  localparam logic [7:0] SC_DATA_XFER_ERROR = 8'h04;
  localparam logic [7:0] SC_INVALID_NAMESPACE = 8'h0B;
  localparam logic [7:0] SC_INVALID_PRP_OFFSET = 8'h13;
  localparam logic [7:0] SC_LBA_OUT_OF_RANGE = 8'h80;
  localparam logic [2:0] SCT_GENERIC = 3'd0;

  localparam nvme_status_t STATUS_SUCCESS = '0;

  typedef struct packed {
    nvme_status_t status;
    logic         phase;
    logic [15:0]  cid;
    logic [15:0]  sqid;
    logic [15:0]  sqhd;
    logic [31:0]  rsvd_dw1;
    logic [31:0]  dw0;
  } nvme_cqe_t;

  // QUEUE CONFIGURATION
  typedef enum logic [1:0] {
    PRIO_URGENT = 2'd0,
    PRIO_HIGH   = 2'd1,
    PRIO_MEDIUM = 2'd2,
    PRIO_LOW    = 2'd3
  } sq_prio_e;

  typedef enum logic [1:0] {
    QOP_CREATE = 2'd0,
    QOP_DELETE = 2'd1,
    QOP_STOP   = 2'd2,
    QOP_START  = 2'd3
  } queue_op_e;

  typedef struct packed {
    queue_op_e op;
    logic      is_cq;
    qid_t      qid;
    page_num_t base_page;
    qptr_t     size;       // entries minus one
    sq_prio_e  prio;       // submission queues
    qid_t      cqid;       // submission queues
    group_t    group;      // submission queues
    vec_t      vector;     // completion queues
    logic      ien;        // completion queues
  } queue_cfg_t;

  typedef struct packed {
    logic                  is_cq;
    qid_t                  qid;
    logic [DB_VALUE_W-1:0] value;
  } doorbell_t;

  // ADMISSION AND FETCH
  typedef struct packed {
    qid_t       qid;
    admit_cnt_t count;
    logic       admin;
    logic       urgent;
  } admit_t;

  typedef struct packed {
    qid_t       qid;
    admit_cnt_t count;
  } fetched_t;

  typedef struct packed {
    nvme_sqe_t  sqe;
    qid_t       qid;
    qptr_t      sq_index;
    cmd_tag_t   tag;
    fetch_tag_t fetch_tag;
    logic       last;       // last entry of its fetch
    logic       error;      // fetch read returned SLVERR or DECERR
    logic       discard;    // returned during the controller reset drain
  } fetched_sqe_t;

  // DISPATCH CONTEXTS
  typedef enum logic [1:0] {
    DIR_NONE    = 2'd0,
    DIR_TO_HOST = 2'd1,
    DIR_TO_DEV  = 2'd2
  } xfer_dir_e;

  typedef struct packed {
    xfer_dir_e   dir;
    xfer_len_t   length;
    logic [63:0] prp1;
    logic [63:0] prp2;
    awid_t       awid;
    group_t      group;
  } xfer_ctx_t;

  typedef struct packed {
    cmd_tag_t  tag;
    xfer_ctx_t xfer;
  } xfer_dispatch_t;

  // A firmware data task: one chunk of a forwarded command, moved through a firmware slot
  typedef struct packed {
    cmd_tag_t     tag;
    xfer_dir_e    dir;
    xfer_len_t    xfer_len;    // the command's transfer length
    xfer_len_t    task_end;    // task offset plus length
    logic [63:0]  prp1;
    logic [63:0]  prp2;
    awid_t        awid;
    logic         prp_reload;  // dispatch okn_prp, else go on from the list position
    chunk_t       chunk;
    slot_t        slot;
    chunk_bytes_t bytes;
  } fw_task_t;

  typedef struct packed {
    qid_t        sqid;
    qid_t        cqid;
    logic [15:0] cid;
    logic        data_done_preset;
  } cpl_ctx_t;

  typedef struct packed {
    cmd_tag_t tag;
    cpl_ctx_t ctx;
  } cpl_dispatch_t;

  typedef struct packed {
    cmd_tag_t     tag;
    nvme_status_t status;
  } tag_status_t;

  typedef struct packed {
    cmd_tag_t     tag;
    nvme_status_t status;
    logic [31:0]  dw0;
  } fw_cpl_t;

  typedef struct packed {
    cmd_tag_t tag;
    qid_t     sqid;
  } tag_release_t;

  typedef struct packed {
    qid_t   qid;
    units_t length_units;
  } charge_t;

  typedef struct packed {
    group_t     group;
    admit_cnt_t count;
  } group_admit_t;

  typedef struct packed {
    group_t group;
    units_t length_units;
  } group_charge_t;

  // PRP ENGINE
  typedef enum logic [1:0] {
    PRP_OK           = 2'd0,
    PRP_XFER_ERROR   = 2'd1,
    PRP_INVALID_OFFS = 2'd2
  } prp_status_e;

  typedef struct packed {
    cmd_tag_t  tag;
    page_idx_t index;
  } prp_req_t;

  typedef struct packed {
    logic [63:0] addr;
    prp_status_e status;
  } prp_rsp_t;

  // FLASH TRANSLATION LAYER CHANNELS
  typedef struct packed {
    cmd_tag_t    tag;
    logic [7:0]  opcode;
    logic [31:0] nsid;
    logic [63:0] slba;
    logic [15:0] nlb;     // blocks minus one
  } ftl_cmd_t;

  typedef struct packed {
    cmd_tag_t     tag;
    chunk_t       chunk;
    slot_t        slot;
    chunk_bytes_t bytes;
  } ftl_rd_post_t;

  typedef struct packed {
    cmd_tag_t     tag;
    chunk_t       chunk;
    slot_t        slot;
    chunk_bytes_t bytes;
    logic         error;
  } ftl_wr_post_t;

  typedef struct packed {
    cmd_tag_t     tag;
    nvme_status_t status;
  } ftl_cpl_t;

  // STAGING BUFFER PORTS
  localparam int unsigned BUF_LANES = 16;
  localparam int unsigned BUF_ROW_BITS = BUF_LANES * 32;
  localparam int unsigned SLOT_DWORD_W = 10;
  localparam int unsigned MEDIA_READ_LATENCY = 3;

  typedef logic [SLOT_DWORD_W-1:0] slot_dword_t;
  typedef logic [BUF_LANES-1:0] lane_mask_t;
  typedef logic [BUF_ROW_BITS-1:0] buf_row_t;

  typedef struct packed {
    logic       write;
    slot_t      slot;
    row_t       row;
    lane_mask_t dword_en;
    buf_row_t   data;
  } media_req_t;

  // a 64-byte window, dword 0 at slot_first/dword, carried on into slot_next
  typedef struct packed {
    logic        write;
    slot_t       slot_first;
    slot_t       slot_next;
    slot_dword_t dword;
    lane_mask_t  dword_en;
    buf_row_t    data;
  } buf_host_req_t;

  // NAMESPACES, GROUPS, VECTORS
  typedef struct packed {
    logic        active;
    logic        lba_4k;    // 4096-byte blocks, else 512
    logic [47:0] size_lba;
  } ns_entry_t;

  typedef enum logic [2:0] {
    GP_T_PEAK   = 3'd0,
    GP_TAU_PEAK = 3'd1,
    GP_T_SUST   = 3'd2,
    GP_TAU_SUST = 3'd3,
    GP_T_BYTE   = 3'd4,
    GP_TAU_BYTE = 3'd5
  } group_param_e;

  typedef struct packed {
    group_t            group;
    group_param_e      param;
    logic [RATE_W-1:0] value;  // cycles with 8 fraction bits
  } group_cfg_t;

  typedef struct packed {
    logic [7:0] hpw;
    logic [7:0] mpw;
    logic [7:0] lpw;
    logic [2:0] burst;
  } arb_cfg_t;

  typedef struct packed {
    vec_t       vector;
    logic [7:0] threshold;
    logic [7:0] time_ticks;
  } vec_cfg_t;

  // MSI-X TABLE AND PBA ACCESS FROM BAR0
  typedef struct packed {
    logic                   write;
    logic                   pba;
    logic [11:0]            offset;
    logic [AXIL_DATA_W-1:0] wdata;
    logic [AXIL_STRB_W-1:0] strb;
  } msix_access_t;

  // FIRMWARE EVENTS
  typedef enum logic [3:0] {
    EVT_DB_VALUE    = 4'd1,
    EVT_DB_REGISTER = 4'd2,
    EVT_FATAL       = 4'd3,
    EVT_LATE_ERROR  = 4'd4,
    EVT_TASK_DONE   = 4'd5,
    EVT_CTRL_RESET  = 4'd6,
    EVT_SHUTDOWN    = 4'd7,
    EVT_ENABLED     = 4'd8
  } event_kind_e;

  typedef enum logic [1:0] {
    FATAL_FETCH_READ = 2'd0,
    FATAL_CQE_WRITE  = 2'd1,
    FATAL_MSIX_WRITE = 2'd2,
    FATAL_BAD_CONFIG = 2'd3
  } fatal_cause_e;

  typedef struct packed {
    event_kind_e kind;
    logic [23:0] data;
  } fw_event_t;

  // BAR0 MAP
  localparam logic [15:0] BAR_CAP = 16'h0000;
  localparam logic [15:0] BAR_VS = 16'h0008;
  localparam logic [15:0] BAR_INTMS = 16'h000C;
  localparam logic [15:0] BAR_INTMC = 16'h0010;
  localparam logic [15:0] BAR_CC = 16'h0014;
  localparam logic [15:0] BAR_CSTS = 16'h001C;
  localparam logic [15:0] BAR_NSSR = 16'h0020;
  localparam logic [15:0] BAR_AQA = 16'h0024;
  localparam logic [15:0] BAR_ASQ = 16'h0028;
  localparam logic [15:0] BAR_ACQ = 16'h0030;
  localparam logic [15:0] BAR_DOORBELL = 16'h1000;
  localparam logic [15:0] BAR_MSIX_TABLE = 16'h2000;
  localparam logic [15:0] BAR_MSIX_PBA = 16'h3000;

  // QUEUE POINTER ARITHMETIC
  // Pointers wrap at size + 1. Each function is one add or subtract with a select.
  localparam int unsigned QPTR_SUM_W = QPTR_W + 2;

  function automatic qptr_t ring_add(qptr_t base, admit_cnt_t count, qptr_t size);
    qptr_t                  sum;
    logic  [QPTR_SUM_W-1:0] wrapped;
    sum = base + QPTR_W'(count);
    wrapped = QPTR_SUM_W'(base) + QPTR_SUM_W'(count) - QPTR_SUM_W'(size) - 1'b1;
    return wrapped[QPTR_SUM_W-1] ? sum : wrapped[QPTR_W-1:0];
  endfunction

  // entries from one pointer forward to another
  function automatic qptr_t ring_distance(qptr_t to_ptr, qptr_t from_ptr, qptr_t size);
    logic  [QPTR_SUM_W-1:0] diff;
    qptr_t                  wrapped;
    diff = QPTR_SUM_W'(to_ptr) - QPTR_SUM_W'(from_ptr);
    wrapped = to_ptr + size + 1'b1 - from_ptr;
    return diff[QPTR_SUM_W-1] ? wrapped : diff[QPTR_W-1:0];
  endfunction

  // CQ room, the size less the entries from the head to the reserve pointer
  function automatic qptr_t ring_room(qptr_t head, qptr_t reserve, qptr_t size);
    logic  [QPTR_SUM_W-1:0] diff;
    qptr_t                  ahead;
    qptr_t                  behind;
    diff   = QPTR_SUM_W'(reserve) - QPTR_SUM_W'(head);
    ahead  = size + head - reserve;
    behind = head - reserve - 1'b1;
    return diff[QPTR_SUM_W-1] ? behind : ahead;
  endfunction

  // a count capped at the largest admission
  function automatic admit_cnt_t admit_level(qptr_t value);
    return (value >= QPTR_W'(MAX_FETCH_ENTRIES)) ? admit_cnt_t'(MAX_FETCH_ENTRIES) :
        admit_cnt_t'(value);
  endfunction

endpackage
