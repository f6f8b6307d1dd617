// not every build option uses every constant
/* verilator lint_off UNUSEDPARAM */
package wb_pkg;

  // build options, set by the file lists
`ifdef WB_ONE_THREAD
  localparam int NUM_THREADS = 1;
`else
  localparam int NUM_THREADS = 2;
`endif

`ifdef WB_NO_FP
  localparam bit FP_EN = 1'b0;
`else
  localparam bit FP_EN = 1'b1;
`endif

`ifdef WB_NO_LOAD_SPEC
  localparam bit LOAD_SPEC_EN = 1'b0;
`else
  localparam bit LOAD_SPEC_EN = 1'b1;
`endif

  // sizes
`ifdef WB_FORMAL_SMALL
  localparam int ROB_ROWS = 16;
  localparam int INT_PREGS = 4 + 4 * NUM_THREADS;
  localparam int NUM_CKPT = 2;
  localparam int IQ_INT_DEPTH = 12;
  localparam int IQ_MEM_DEPTH = 16;
`elsif WB_REDUCED
  localparam int ROB_ROWS = 16;
  localparam int INT_PREGS = 96;
  localparam int NUM_CKPT = 4;
  localparam int IQ_INT_DEPTH = 8;
  localparam int IQ_MEM_DEPTH = 12;
`else
  localparam int ROB_ROWS = 48;
  localparam int INT_PREGS = 256;
  localparam int NUM_CKPT = 12;
  localparam int IQ_INT_DEPTH = 24;
  localparam int IQ_MEM_DEPTH = 32;
`endif
  localparam int FP_PREGS = FP_EN ? 192 : 0;

  // reorder-buffer arrays of any size go to register-file macros, which count as one
  // cell each in the flow
  localparam int ROB_MACRO_BITS = 0;
  localparam int IQ_FP_DEPTH = 32;
  localparam int HARDEN_DELAY = 12;
`ifdef WB_FORMAL_SMALL
  localparam int SHADOW_DEPTH = 8;
  localparam int FREE_QUEUE_DEPTH = 4;
`else
  localparam int SHADOW_DEPTH = 48;
  localparam int FREE_QUEUE_DEPTH = 8;
`endif

  localparam int RENAME_W = 4;
  localparam int RETIRE_W = 4;
  localparam int WALK_W = 4;
  localparam int LANE_W = 2;
  localparam int NUM_SRC = 3;

  localparam int THREAD_W = 1;
`ifdef WB_FORMAL_SMALL
  localparam int SEQ_W = 6;
`else
  localparam int SEQ_W = 10;
`endif
  localparam int ROB_ENTRIES = ROB_ROWS * RENAME_W;
  localparam int ROB_ROW_W = $clog2(ROB_ROWS);
  localparam int ROB_IDX_W = ROB_ROW_W + LANE_W;
  localparam int ROB_CNT_W = $clog2(ROB_ROWS + 1);

`ifdef WB_FORMAL_SMALL
  localparam int ARCH_REGS = 4;
  localparam int ARCH_W = 2;
`else
  localparam int ARCH_REGS = 32;
  localparam int ARCH_W = 5;
`endif
  localparam int MAX_PREGS = (INT_PREGS > FP_PREGS) ? INT_PREGS : FP_PREGS;
  localparam int PREG_W = $clog2(MAX_PREGS);
  localparam int PTAG_W = PREG_W + 1;
  localparam int NUM_DOMAINS = FP_EN ? 2 : 1;
  localparam int DOM_INT = 0;
  localparam int DOM_FP = 1;

  localparam int CKPT_W = $clog2(NUM_CKPT);
  localparam int SHADOW_W = $clog2(SHADOW_DEPTH);
  localparam int IQ_INT_CNT_W = $clog2(IQ_INT_DEPTH + 1);
  localparam int IQ_MEM_CNT_W = $clog2(IQ_MEM_DEPTH + 1);
  localparam int IQ_FP_CNT_W = $clog2(IQ_FP_DEPTH + 1);
  localparam int IQ_CNT_W = 8;

  localparam int XLEN = 64;
  localparam int VADDR_W = 39;
  localparam int IMM_W = 32;
  localparam int CTRL_W = 12;
  localparam int CAUSE_W = 6;
  localparam int FFLAGS_W = 5;
  localparam int HANG_W = 16;

  // scheduler queues and issue ports
  localparam int NUM_QUEUES = 4;
  localparam int Q_INT0 = 0;
  localparam int Q_INT1 = 1;
  localparam int Q_MEM = 2;
  localparam int Q_FP = 3;

  localparam int NUM_PORTS = 8;
  localparam int P_ALU0 = 0;
  localparam int P_ALUBR = 1;
  localparam int P_ALU1 = 2;
  localparam int P_ALUMD = 3;
  localparam int P_MEM0 = 4;
  localparam int P_MEM1 = 5;
  localparam int P_FP0 = 6;
  localparam int P_FP1 = 7;
  localparam int NUM_MEM_PORTS = 2;

  // wakeup bus slots
  localparam int NUM_WAKE = 11;
  localparam int W_ALU0 = 0;
  localparam int W_ALUBR = 1;
  localparam int W_ALU1 = 2;
  localparam int W_ALUMD = 3;
  localparam int W_DIV = 4;
  localparam int W_MEM0 = 5;
  localparam int W_MEM1 = 6;
  localparam int W_FILL = 7;
  localparam int W_FP0 = 8;
  localparam int W_FP1 = 9;
  localparam int W_FDIV = 10;

  // fixed latencies, issue packet to first dependent packet
  localparam int LAT_ALU = 1;
  localparam int LAT_MUL = 3;
  localparam int LAT_LOAD = 4;
  localparam int LAT_FMA = 4;
  localparam int LSU_RPT_LAT = 4;

  // one poison bit per load port and report cycle in flight
  localparam int POISON_W = NUM_MEM_PORTS * LSU_RPT_LAT;

  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  typedef logic [THREAD_W-1:0] tid_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [ROB_ROW_W-1:0] rob_row_t;
  typedef logic [SHADOW_W-1:0] shadow_ptr_t;
  typedef logic [SHADOW_W:0] shadow_cnt_t;
  typedef logic [SHADOW_DEPTH-1:0] shadow_vec_t;
  typedef logic [ROB_IDX_W-1:0] rob_idx_t;
  typedef logic [ARCH_W-1:0] areg_t;
  typedef logic [PREG_W-1:0] preg_t;
  typedef logic [PTAG_W-1:0] ptag_t;
  typedef logic [CKPT_W-1:0] ckpt_id_t;
  typedef logic [NUM_CKPT-1:0] ckpt_mask_t;
  typedef logic [POISON_W-1:0] poison_t;
  typedef logic [VADDR_W-1:0] vaddr_t;
  typedef logic [CAUSE_W-1:0] cause_t;
  typedef logic [FFLAGS_W-1:0] fflags_t;

  typedef enum logic [3:0] {
    CL_NOP = 4'd0,
    CL_ALU = 4'd1,
    CL_BR = 4'd2,
    CL_MUL = 4'd3,
    CL_DIV = 4'd4,
    CL_LOAD = 4'd5,
    CL_STORE = 4'd6,
    CL_FENCE = 4'd7,
    CL_CSR = 4'd8,
    CL_FMA = 4'd9,
    CL_FDIV = 4'd10,
    CL_FMISC = 4'd11
  } uop_class_e;

  typedef enum logic [1:0] {
    PART_WHOLE = 2'd0,
    PART_STA   = 2'd1,
    PART_STD   = 2'd2
  } uop_part_e;

  typedef enum logic [1:0] {
    LSU_HIT  = 2'd0,
    LSU_MISS = 2'd1,
    LSU_BANK = 2'd2
  } lsu_kind_e;

  typedef enum logic [2:0] {
    KR_MISPREDICT = 3'd0,
    KR_ORDER = 3'd1,
    KR_EXCEPTION = 3'd2,
    KR_INTERRUPT = 3'd3,
    KR_RETRY = 3'd4,
    KR_REBUILD = 3'd5,
    KR_ROLLBACK = 3'd6,
    KR_MCHECK = 3'd7
  } kill_reason_e;

  typedef enum logic [1:0] {
    TK_EXCEPTION = 2'd0,
    TK_INTERRUPT = 2'd1,
    TK_MCHECK = 2'd2
  } trap_kind_e;

  typedef enum logic [3:0] {
    ES_NONE = 4'd0,
    ES_RESULT = 4'd1,
    ES_CLUSTER = 4'd2,
    ES_IQ_PAYLOAD = 4'd3,
    ES_SPEC_MAP = 4'd4,
    ES_CKPT = 4'd5,
    ES_COMMIT_MAP = 4'd6,
    ES_FREE_LIST = 4'd7,
    ES_SHADOW = 4'd8,
    ES_ROB = 4'd9,
    ES_ROLLBACK_NR = 4'd10,
    ES_UNKNOWN_TAG = 4'd11,
    ES_HANG = 4'd12,
    ES_ORDER_NR = 4'd13
  } err_src_e;

  // RISC-V exception causes used by the engine itself
  localparam cause_t CAUSE_ILLEGAL = 6'd2;
  localparam cause_t CAUSE_MCHECK = 6'd63;

  // architectural operand from decode
  typedef struct packed {
    logic  valid;
    logic  fp;
    areg_t idx;
  } aop_t;

  // decode queue lane
  typedef struct packed {
    vaddr_t pc;
    logic inst_end;
    uop_class_e cls;
    logic [CTRL_W-1:0] ctrl;
    logic [IMM_W-1:0] imm;
    aop_t [NUM_SRC-1:0] src;
    aop_t dst;
    logic nonretry;
    logic pc_used;
    logic exc;
    cause_t cause;
  } dec_uop_t;

  // issue packet to the execution cluster
  typedef struct packed {
    tid_t tid;
    rob_idx_t rob;
    seq_t seq;
    uop_class_e cls;
    uop_part_e part;
    logic [CTRL_W-1:0] ctrl;
    logic [IMM_W-1:0] imm;
    vaddr_t pc;
    logic [NUM_SRC-1:0] src_valid;
    ptag_t [NUM_SRC-1:0] src;
    logic dst_valid;
    ptag_t dst;
  } iss_pkt_t;

  // completion report from the execution cluster
  typedef struct packed {
    tid_t tid;
    rob_idx_t rob;
    seq_t seq;
    uop_part_e part;
    logic exc;
    cause_t cause;
    logic [XLEN-1:0] tval;
    fflags_t fflags;
    logic fflags_wr;
    logic res_err;
  } cmpl_t;

  // branch resolution
  typedef struct packed {
    tid_t tid;
    rob_idx_t rob;
    seq_t seq;
    logic mispredict;
    vaddr_t target;
  } br_rsl_t;

  // load-store unit reports
  typedef struct packed {
    tid_t tid;
    rob_idx_t rob;
    seq_t seq;
    lsu_kind_e kind;
    logic mmio;
  } lsu_rpt_t;

  typedef struct packed {
    tid_t tid;
    rob_idx_t rob;
    seq_t seq;
  } uop_ref_t;

  typedef struct packed {
    cmpl_t cmpl;
    logic  dst_valid;
    ptag_t dst;
  } lsu_fill_t;

  // kill and refetch, one bundle per thread
  typedef struct packed {
    logic valid;
    seq_t seq;
    kill_reason_e reason;
    logic refetch;
    vaddr_t pc;
  } kill_t;

  // trap hand-off, one per thread
  typedef struct packed {
    trap_kind_e kind;
    cause_t cause;
    vaddr_t pc;
    logic [XLEN-1:0] tval;
  } trap_t;

  // retire trace lane
  typedef struct packed {
    seq_t seq;
    rob_idx_t rob;
    vaddr_t pc;
    logic inst_end;
    logic dst_valid;
    logic dst_fp;
    areg_t dst_arch;
    ptag_t dst_tag;
    fflags_t fflags;
  } rt_lane_t;

  // wakeup broadcast
  typedef struct packed {
    logic valid;
    ptag_t tag;
    poison_t poison;
  } wake_t;

  // internal kill, seq is the first killed micro-op
  typedef struct packed {
    logic valid;
    seq_t seq;
    logic keep_rows;
  } ikill_t;

  // rename group lane in D1, built by wb_dispatch in D0
  typedef struct packed {
    logic valid;
    dec_uop_t uop;
    logic [NUM_SRC-1:0] src_hit;
    logic [NUM_SRC-1:0][LANE_W-1:0] src_lane;
    logic prev_hit;
    logic [LANE_W-1:0] prev_lane;
    logic map_we;
    logic [1:0] iq_sel;
    logic no_issue;
  } d1_lane_t;

  // renamed micro-op as written into a scheduler in D2
  typedef struct packed {
    tid_t tid;
    rob_idx_t rob;
    seq_t seq;
    uop_class_e cls;
    logic [CTRL_W-1:0] ctrl;
    logic [IMM_W-1:0] imm;
    vaddr_t pc;
    logic pc_used;
    logic [NUM_SRC-1:0] src_valid;
    ptag_t [NUM_SRC-1:0] src;
    logic [NUM_SRC-1:0] src_ready;
    poison_t [NUM_SRC-1:0] src_poison;
    logic dst_valid;
    ptag_t dst;
    logic at_head;
  } iq_uop_t;

  // the same micro-op without its pc, as the memory and FP queues bank it
  typedef struct packed {
    tid_t tid;
    rob_idx_t rob;
    seq_t seq;
    uop_class_e cls;
    logic [CTRL_W-1:0] ctrl;
    logic [IMM_W-1:0] imm;
    logic [NUM_SRC-1:0] src_valid;
    ptag_t [NUM_SRC-1:0] src;
    logic [NUM_SRC-1:0] src_ready;
    poison_t [NUM_SRC-1:0] src_poison;
    logic dst_valid;
    ptag_t dst;
    logic at_head;
  } iq_lane_t;

  // reorder buffer entry as written in D2 and held in the row RAM
  typedef struct packed {
    logic   inst_end;
    logic   nonretry;
    logic   exc;
    cause_t cause;
    logic   dst_valid;
    logic   dst_fp;
    areg_t  dst_arch;
    ptag_t  new_tag;
    ptag_t  prev_tag;
  } rob_wr_t;

  // check bits stored beside each reorder-buffer entry
  localparam int ROB_CHK_MAP = 0;
  localparam int ROB_CHK_CTL = 1;
  localparam int ROB_CHK_NR = 2;
  localparam int ROB_CHK_W = 3;

  typedef struct packed {
    rob_wr_t uop;
    logic [ROB_CHK_W-1:0] chk;
  } rob_slot_t;

  // reorder buffer entry as read at the head and in a walk
  typedef struct packed {
    logic valid;
    seq_t seq;
    logic inst_end;
    logic nonretry;
    logic done;
    logic exc;
    cause_t cause;
    logic res_err;
    fflags_t fflags;
    logic fflags_wr;
    logic dst_valid;
    logic dst_fp;
    areg_t dst_arch;
    ptag_t new_tag;
    ptag_t prev_tag;
    logic par_err;
  } rob_rd_t;

  // committed map write and shadow push at retire
  typedef struct packed {
    logic  valid;
    tid_t  tid;
    seq_t  seq;
    logic  fp;
    areg_t arch;
    ptag_t new_tag;
    ptag_t prev_tag;
  } retire_map_t;

  // walk step, one lane of a reverse walk
  typedef struct packed {
    logic  valid;
    logic  fp;
    areg_t arch;
    ptag_t new_tag;
    ptag_t prev_tag;
  } walk_lane_t;

  // error report to wb_ras and wb_recover
  typedef struct packed {
    logic valid;
    err_src_e src;
    logic [7:0] index;
    logic tid_known;
    tid_t tid;
  } err_rpt_t;

  // caps and controls from wb_ras
  typedef struct packed {
    logic [7:0] rob_cap;
    logic [7:0] iq_cap;
  } thread_caps_t;

  // memory scheduler and load-hit speculation
  localparam int POISON_SLOT_W = $clog2(LSU_RPT_LAT);
  localparam int SRC_STORE_DATA = 1;
  localparam int REPLAY_INTERVAL = 256;
  localparam int REPLAY_BACKOFF_UNIT = 16;
  localparam int CANCEL_CNT_W = 2;
  localparam int CANCEL_BACKOFF = 2;

  typedef logic [POISON_SLOT_W-1:0] poison_slot_t;

  // memory scheduler entry as written in D2
  typedef struct packed {
    tid_t                tid;
    rob_idx_t            rob;
    seq_t                seq;
    uop_class_e          cls;
    logic [CTRL_W-1:0]   ctrl;
    logic [IMM_W-1:0]    imm;
    logic [NUM_SRC-1:0]  src_valid;
    ptag_t [NUM_SRC-1:0] src;
    logic                dst_valid;
    ptag_t               dst;
    logic                at_head;
  } iq_mem_body_t;

  // address sources are integer registers, which the FP ports also write, store data can be
  // either, and src[2] names only FP registers
  localparam logic [NUM_WAKE-1:0] WAKE_INT_SLOTS = ~(NUM_WAKE'(1) << W_FDIV);
  localparam logic [NUM_WAKE-1:0] WAKE_FP_PORTS = (NUM_WAKE'(1) << W_FP0)
                                                  | (NUM_WAKE'(1) << W_FP1)
                                                  | (NUM_WAKE'(1) << W_FDIV);
  localparam int SRC_FP_ONLY = 2;

  function automatic logic [NUM_WAKE-1:0] mem_src_wake_en(int src);
    logic [NUM_WAKE-1:0] en;
    case (src)
      SRC_STORE_DATA: en = '1;
      SRC_FP_ONLY:
      en = FP_EN ? WAKE_FP_PORTS | (NUM_WAKE'(1) << W_MEM0) | (NUM_WAKE'(1) << W_MEM1)
          | (NUM_WAKE'(1) << W_FILL) : '0;
      default: en = WAKE_INT_SLOTS;
    endcase
    return FP_EN ? en : en & ~WAKE_FP_PORTS;
  endfunction

  // a wakeup whose poison is killed in its own cycle wakes nothing
  function automatic wake_t [NUM_WAKE-1:0] wake_alive(wake_t [NUM_WAKE-1:0] wake, poison_t kill);
    wake_t [NUM_WAKE-1:0] alive;
    alive = wake;
    for (int k = 0; k < NUM_WAKE; k++) begin
      alive[k].valid = wake[k].valid && !(|(wake[k].poison & kill));
    end
    return alive;
  endfunction

  function automatic logic wake_live(wake_t [NUM_WAKE-1:0] wake, logic [NUM_WAKE-1:0] en,
                                     ptag_t tag);
    logic hit;
    hit = 1'b0;
    for (int k = 0; k < NUM_WAKE; k++) begin
      hit |= en[k] && wake[k].valid && (wake[k].tag == tag);
    end
    return hit;
  endfunction

  function automatic poison_t wake_poison_of(wake_t [NUM_WAKE-1:0] wake, logic [NUM_WAKE-1:0] en,
                                             ptag_t tag);
    poison_t poison;
    poison = '0;
    for (int k = 0; k < NUM_WAKE; k++) begin
      if (en[k] && wake[k].valid && (wake[k].tag == tag)) begin
        poison |= wake[k].poison;
      end
    end
    return poison;
  endfunction

  // sources that a memory micro-op part reads
  function automatic logic [NUM_SRC-1:0] mem_part_srcs(uop_part_e part);
    logic [NUM_SRC-1:0] data;
    data = NUM_SRC'(1) << SRC_STORE_DATA;
    case (part)
      PART_STA: return ~data;
      PART_STD: return data;
      default:  return '1;
    endcase
  endfunction

  // ready table and integer scheduler
  localparam int INT_SRC_MAX = 2;
  localparam int IQ_INT_BANKS = 4;
  localparam logic [NUM_WAKE-1:0] WAKE_FP_EN = (NUM_WAKE'(1) << W_MEM0) | (NUM_WAKE'(1) << W_MEM1)
                                               | (NUM_WAKE'(1) << W_FILL) | (NUM_WAKE'(1) << W_FP0)
                                               | (NUM_WAKE'(1) << W_FP1) | (NUM_WAKE'(1) << W_FDIV);
  localparam logic [NUM_WAKE-1:0] WAKE_INT_EN = ~(NUM_WAKE'(1) << W_FDIV);
  localparam logic [NUM_WAKE-1:0] WAKE_POISON_EN = (NUM_WAKE'(1) << W_ALU0)
                                                   | (NUM_WAKE'(1) << W_ALUBR)
                                                   | (NUM_WAKE'(1) << W_ALU1)
                                                   | (NUM_WAKE'(1) << W_ALUMD)
                                                   | (NUM_WAKE'(1) << W_MEM0)
                                                   | (NUM_WAKE'(1) << W_MEM1)
                                                   | (NUM_WAKE'(FP_EN) << W_FP0)
                                                   | (NUM_WAKE'(FP_EN) << W_FP1);

  // integer queue entry, the fields that wakeup and select read
  typedef struct packed {
    tid_t                    tid;
    seq_t                    seq;
    uop_class_e              cls;
    rob_idx_t                rob;
    logic [INT_SRC_MAX-1:0]  src_valid;
    ptag_t [INT_SRC_MAX-1:0] src;
    ptag_t                   dst;
    logic                    fast;
    logic                    at_head;
    logic                    pc_used;
  } iq_int_sched_t;

  // integer queue payload, read in the cycle after select
  typedef struct packed {
    logic [CTRL_W-1:0] ctrl;
    logic [IMM_W-1:0]  imm;
    logic              dst_valid;
    logic              parity;
  } iq_int_payload_t;

  // integer queue write image of one lane or bank
  typedef struct packed {
    iq_int_sched_t             sched;
    iq_int_payload_t           payload;
    logic [INT_SRC_MAX-1:0]    ready;
    poison_t [INT_SRC_MAX-1:0] poison;
  } iq_int_lane_t;

  // the packet and the entry flags that select and wakeup read
  localparam int IQ_INT_PAR_W = $bits(iss_pkt_t) + 3;

  // the pc comes from the reorder buffer's copy and is not covered
  // verilator lint_off UNUSEDSIGNAL
  function automatic iss_pkt_t iq_int_pkt(iq_int_sched_t sched, iq_int_payload_t payload);
    iss_pkt_t pkt;
    pkt           = '0;
    pkt.tid       = sched.tid;
    pkt.rob       = sched.rob;
    pkt.seq       = sched.seq;
    pkt.cls       = sched.cls;
    pkt.part      = PART_WHOLE;
    pkt.ctrl      = payload.ctrl;
    pkt.imm       = payload.imm;
    pkt.dst_valid = payload.dst_valid;
    pkt.dst       = sched.dst;
    for (int s = 0; s < INT_SRC_MAX; s++) begin
      pkt.src_valid[s] = sched.src_valid[s];
      pkt.src[s]       = sched.src[s];
    end
    return pkt;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [IQ_INT_PAR_W-1:0] iq_int_par_word(iq_int_sched_t sched,
                                                              iq_int_payload_t payload);
    return {iq_int_pkt(sched, payload), sched.at_head, sched.fast, sched.pc_used};
  endfunction

  // floating-point scheduler
  localparam int IQ_FP_BANKS = RENAME_W;
  localparam int IQ_FP_BANK_DEPTH = IQ_FP_DEPTH / IQ_FP_BANKS;
  localparam int IQ_FP_IDX_W = $clog2(IQ_FP_DEPTH);
  localparam int P_FDIV = P_FP1;

  typedef struct packed {
    tid_t                tid;
    rob_idx_t            rob;
    seq_t                seq;
    uop_class_e          cls;
    logic [CTRL_W-1:0]   ctrl;
    logic [IMM_W-1:0]    imm;
    logic [NUM_SRC-1:0]  src_valid;
    ptag_t [NUM_SRC-1:0] src;
    logic                dst_valid;
    ptag_t               dst;
  } iq_fp_body_t;

  typedef struct packed {
    iq_fp_body_t body;
    logic        at_head;
    logic        parity;
  } iq_fp_entry_t;

  // shadow-queue pointer moved on by up to twice the depth
  function automatic shadow_ptr_t shadow_ptr_add(shadow_ptr_t ptr, shadow_cnt_t offset);
    logic [SHADOW_W+1:0] sum;
    sum = (SHADOW_W + 2)'(ptr) + (SHADOW_W + 2)'(offset);
    if (sum >= (SHADOW_W + 2)'(2 * SHADOW_DEPTH)) begin
      sum = sum - (SHADOW_W + 2)'(2 * SHADOW_DEPTH);
    end else if (sum >= (SHADOW_W + 2)'(SHADOW_DEPTH)) begin
      sum = sum - (SHADOW_W + 2)'(SHADOW_DEPTH);
    end
    return shadow_ptr_t'(sum);
  endfunction

  function automatic shadow_vec_t shadow_decode(shadow_ptr_t ptr);
    shadow_vec_t vec;
    for (int e = 0; e < SHADOW_DEPTH; e++) begin
      vec[e] = (ptr == shadow_ptr_t'(e));
    end
    return vec;
  endfunction

  // one-hot shadow pointer moved on by a fixed offset
  function automatic shadow_vec_t shadow_rotate(shadow_vec_t vec, int offset);
    shadow_vec_t out;
    for (int e = 0; e < SHADOW_DEPTH; e++) begin
      out[(e+offset)%SHADOW_DEPTH] = vec[e];
    end
    return out;
  endfunction

  // wrapped sequence compare, a is older than b
  function automatic logic seq_older(seq_t a, seq_t b);
    seq_t diff;
    diff = b - a;
    return (diff != '0) && !diff[SEQ_W-1];
  endfunction

  // a is at or after the first killed seq k
  function automatic logic seq_killed(seq_t a, seq_t k);
    return !seq_older(a, k);
  endfunction

  // a kill of this cycle covers the micro-op
  // the pc is left behind
  // verilator lint_off UNUSEDSIGNAL
  function automatic iq_lane_t iq_lane_of(iq_uop_t uop);
    iq_lane_t lane;
    lane.tid = uop.tid;
    lane.rob = uop.rob;
    lane.seq = uop.seq;
    lane.cls = uop.cls;
    lane.ctrl = uop.ctrl;
    lane.imm = uop.imm;
    lane.src_valid = uop.src_valid;
    lane.src = uop.src;
    lane.src_ready = uop.src_ready;
    lane.src_poison = uop.src_poison;
    lane.dst_valid = uop.dst_valid;
    lane.dst = uop.dst;
    lane.at_head = uop.at_head;
    return lane;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic kill_hit(ikill_t [NUM_THREADS-1:0] kill, tid_t tid, seq_t seq);
    logic hit;
    hit = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      hit |= (tid == tid_t'(t)) && kill[t].valid && seq_killed(seq, kill[t].seq);
    end
    return hit;
  endfunction

  // alternate between two requesting threads, thread 0 only in a one-thread build
  function automatic tid_t rr_pick(logic [NUM_THREADS-1:0] req, tid_t last);
    return tid_t'((NUM_THREADS > 1) && req[NUM_THREADS-1] && (!req[0] || (last == '0)));
  endfunction

  // index of the set bit of a one-hot vector, narrower vectors are zero-extended by the
  // caller and the index cut to their width
  localparam int ONEHOT_MAX = 64;
  localparam int ONEHOT_IDX_W = $clog2(ONEHOT_MAX);

  function automatic logic [ONEHOT_IDX_W-1:0] onehot_index(logic [ONEHOT_MAX-1:0] onehot);
    logic [ONEHOT_IDX_W-1:0] idx;
    idx = '0;
    for (int k = 0; k < ONEHOT_MAX; k++) begin
      idx |= onehot[k] ? ONEHOT_IDX_W'(k) : '0;
    end
    return idx;
  endfunction

  function automatic logic class_is_fp(uop_class_e c);
    return (c == CL_FMA) || (c == CL_FDIV) || (c == CL_FMISC);
  endfunction

  function automatic logic class_is_mem(uop_class_e c);
    return (c == CL_LOAD) || (c == CL_STORE) || (c == CL_FENCE);
  endfunction

  // post-retire rollback, retry and check-stop
  localparam int WIN_GROUPS = 16;
  localparam int WIN_W = $clog2(WIN_GROUPS);

  typedef enum logic [1:0] {
    RS_NONE = 2'd0,
    RS_RETRIED = 2'd1,
    RS_ESCALATED = 2'd2
  } retry_state_e;

  // request of a thread from the error classifier
  typedef struct packed {
    logic rollback;
    seq_t seq;
    logic head_flush;
    kill_reason_e reason;
    logic mcheck;
  } err_act_t;

endpackage
/* verilator lint_on UNUSEDPARAM */
