// Shared widths, limits and structs of the turbo decoder subsystem
package mct_pkg;

  // Shared limits are listed whole, so a build or unit may leave some unused
  /* verilator lint_off UNUSEDPARAM */

  // Build limits (the large build uses every maximum)
  localparam int unsigned SisoMax = 16;
  localparam int unsigned SisoIdW = 4;
  localparam int unsigned LaneCountW = 5;
  localparam int unsigned QueueMax = 8;
  localparam int unsigned QueueIdW = 3;
  localparam int unsigned AddrW = 40;
  localparam int unsigned AxiIdW = 2;
  localparam int unsigned RingIdxW = 13;

  // Packing of small blocks: at most SegmentsMax blocks decode at once, each on an
  // aligned group of G = (S/Q) << group_log engines (see pack_segments)
  localparam int unsigned SegmentsMax = 4;
  localparam int unsigned SegmentW = 2;
  localparam int unsigned GroupLogW = 2;

  // Code block limits
  localparam int unsigned KMin = 40;
  localparam int unsigned KMax = 6144;
  localparam int unsigned KW = 13;
  localparam int unsigned EW = 20;
  localparam int unsigned NcbW = 15;
  localparam int unsigned SubblockCols = 32;
  localparam int unsigned RowsMax = 193;
  localparam int unsigned RowsW = 8;
  localparam int unsigned KwMax = 18528;
  localparam int unsigned TailSteps = 3;
  localparam int unsigned RvW = 2;

  // Duo-binary tail-biting code limits, in couples
  localparam int unsigned DbNMin = 24;
  localparam int unsigned DbNMax = 2400;
  localparam int unsigned DbNW = 12;
  localparam int unsigned DbWindowSteps = 16;
  localparam int unsigned DbPeriodMax = 16;
  localparam int unsigned DbPeriodW = 4;
  localparam int unsigned DbCirculationRows = 6;

  // Soft value widths and limits
  localparam int unsigned SoftW = 8;
  localparam int signed SoftMax = 127;
  localparam int unsigned ChW = 6;
  localparam int signed ChMax = 31;
  localparam int unsigned ExtW = 8;
  localparam int signed ExtMax = 127;
  localparam int unsigned AprW = 7;
  localparam int signed AprMax = 63;
  localparam int unsigned MetricW = 10;
  localparam int unsigned NumStates = 8;
  localparam int unsigned KnownStatePenalty = 64;
  localparam int unsigned ScaleW = 5;
  localparam int unsigned ScaleOne = 16;
  localparam int unsigned IterW = 4;
  localparam int unsigned CrcW = 24;

  // Decoder windows and stores
  localparam int unsigned WindowSteps = 32;
  localparam int unsigned WindowR4Max = 31;
  localparam int unsigned WindowsMax = 192;
  localparam int unsigned WindowsW = 8;
  localparam int unsigned RowW = 12;
  localparam int unsigned CbAddrW = 11;
  localparam int unsigned ExtAddrW = 10;
  localparam int unsigned JobSlots = 8;
  localparam int unsigned JobSlotW = 3;
  localparam int unsigned EncSlots = 2;
  localparam int unsigned EncSlotW = 1;

  // Log-MAP correction, indexed by the metric difference
  localparam int unsigned MaxStarTableSize = 9;
  localparam logic [1:0] MaxStarTable[MaxStarTableSize] = '{
      2'd3,
      2'd2,
      2'd2,
      2'd2,
      2'd1,
      2'd1,
      2'd1,
      2'd1,
      2'd1
  };

  // Default global tables
  localparam logic [CrcW-1:0] CrcPoly1Default = 24'h864CFB;
  localparam logic [CrcW-1:0] CrcPoly2Default = 24'h800063;

  // Descriptor field codes
  typedef enum logic [3:0] {
    OP_DECODE = 4'd0,
    OP_ENCODE = 4'd1
  } op_e;

  typedef enum logic [0:0] {
    CODE_LTE = 1'b0,
    CODE_DB  = 1'b1
  } code_e;

  typedef enum logic [0:0] {
    ALGO_MAXLOG = 1'b0,
    ALGO_LOGMAP = 1'b1
  } algo_e;

  typedef enum logic [1:0] {
    CRC_NONE  = 2'd0,
    CRC_POLY1 = 2'd1,
    CRC_POLY2 = 2'd2,
    CRC_RSVD  = 2'd3
  } crc_sel_e;

  typedef enum logic [1:0] {
    STOP_NONE   = 2'd0,
    STOP_CRC    = 2'd1,
    STOP_STABLE = 2'd2,
    STOP_EITHER = 2'd3
  } stop_e;

  typedef enum logic [1:0] {
    HARQ_NONE    = 2'd0,
    HARQ_STORE   = 2'd1,
    HARQ_COMBINE = 2'd2,
    HARQ_RSVD    = 2'd3
  } harq_e;

  // Completion status and reason codes
  typedef enum logic [7:0] {
    CPL_OK        = 8'd0,
    CPL_INVALID   = 8'd1,
    CPL_ABORTED   = 8'd2,
    CPL_FLUSHED   = 8'd3,
    CPL_DMA_ERROR = 8'd4,
    CPL_FETCH_ERR = 8'd5
  } cpl_status_e;

  typedef enum logic [7:0] {
    RSN_NONE         = 8'd0,
    RSN_OP           = 8'd1,
    RSN_K_RANGE      = 8'd2,
    RSN_F1_EVEN      = 8'd3,
    RSN_F2_ODD       = 8'd4,
    RSN_F_RANGE      = 8'd5,
    RSN_QPP_NOT_PERM = 8'd6,
    RSN_E_BELOW_K    = 8'd7,
    RSN_RESERVED     = 8'd8,
    RSN_FILLER       = 8'd9,
    RSN_NCB          = 8'd10,
    RSN_ITER         = 8'd11,
    RSN_SCALE        = 8'd12,
    RSN_ALIGN        = 8'd13,
    RSN_DB_N         = 8'd14,
    RSN_DB_P_RANGE   = 8'd15,
    RSN_ARP_NOT_PERM = 8'd16,
    RSN_DB_PATTERN   = 8'd17,
    RSN_DB_E         = 8'd18,
    RSN_DB_MODE      = 8'd19
  } cpl_reason_e;

  // DMA error channels, reported in the reason field of CPL_DMA_ERROR
  typedef enum logic [6:0] {
    DMA_CH_LLR      = 7'd1,
    DMA_CH_HARQ_IN  = 7'd2,
    DMA_CH_HARQ_OUT = 7'd3,
    DMA_CH_OUTPUT   = 7'd4,
    DMA_CH_ENC_IN   = 7'd5,
    DMA_CH_ENC_OUT  = 7'd6
  } dma_channel_e;

  // DMA clients
  localparam int unsigned DmaReadClients = 4;
  localparam int unsigned DmaWriteClients = 4;
  localparam int unsigned RdClientDesc = 0;
  localparam int unsigned RdClientLlr = 1;
  localparam int unsigned RdClientHarqIn = 2;
  localparam int unsigned RdClientEncIn = 3;
  localparam int unsigned WrClientHarqOut = 0;
  localparam int unsigned WrClientDecOut = 1;
  localparam int unsigned WrClientEncOut = 2;
  localparam int unsigned WrClientCpl = 3;
  localparam int unsigned DmaBeatsW = 16;
  localparam int unsigned BufferAlignBytes = 64;

  // Descriptor as stored in memory, 64 bytes, word 0 at the lowest address. Words 5, 14
  // and 15 carry duo-binary fields and are reserved in an LTE job.
  typedef struct packed {
    logic [23:0] rsvd15;
    logic [DbPeriodW-1:0] w_period;
    logic [DbPeriodW-1:0] y_period;
    logic [DbPeriodMax-1:0] w_pattern;
    logic [DbPeriodMax-1:0] y_pattern;
    logic [63:0] out_addr;
    logic [63:0] harq_out_addr;
    logic [63:0] harq_in_addr;
    logic [63:0] in_addr;
    logic [2:0] rsvd5b;
    logic [KW-1:0] p3;
    logic [2:0] rsvd5a;
    logic [KW-1:0] p2;
    logic [IterW-1:0] it_max;
    logic [IterW-1:0] it_min;
    logic [2:0] rsvd4b;
    logic [ScaleW-1:0] scale;
    logic rsvd4a;
    logic [NcbW-1:0] ncb;
    logic [11:0] rsvd3;
    logic [EW-1:0] e;
    logic [2:0] rsvd2b;
    logic [KW-1:0] f2;
    logic [2:0] rsvd2a;
    logic [KW-1:0] f1;
    logic [2:0] rsvd1b;
    logic [KW-1:0] filler;
    logic [2:0] rsvd1a;
    logic [KW-1:0] k;
    logic [15:0] tag;
    logic [1:0] rsvd0;
    code_e code;
    logic [RvW-1:0] rv;
    logic [1:0] harq;
    logic [1:0] stop;
    logic [1:0] crc;
    logic algo;
    logic [3:0] op;
  } desc_t;

  localparam int unsigned DescBytes = 64;
  localparam int unsigned DescW = $bits(desc_t);

  // Completion record as stored in memory, 16 bytes
  typedef struct packed {
    logic [31:0] word3;
    logic [15:0] rsvd2;
    logic [2:0] rsvd2a;
    logic [KW-1:0] k;
    logic [6:0] rsvd1;
    logic encode;
    logic early_stop;
    logic harq_partial;
    logic crc_checked;
    logic crc_pass;
    logic [IterW-1:0] iterations;
    logic [15:0] sq_index;
    logic [15:0] tag;
    logic [7:0] reason;
    logic [7:0] status;
  } cpl_t;

  localparam int unsigned CplBytes = 16;
  localparam int unsigned CplW = $bits(cpl_t);

  // Per-queue statistics, status counters in QSTAT register order
  localparam int unsigned QstatCounts = 7;
  localparam int unsigned QstatBitsW = 48;

  typedef struct packed {
    logic [QstatCounts-1:0][31:0] count;
    logic [QstatBitsW-1:0]        bits;
    logic [31:0]                  iterations;
    logic [31:0]                  early_stop;
  } qstat_t;

  // The status counter and sums that one record changes
  typedef struct packed {
    logic [31:0]           count;
    logic [QstatBitsW-1:0] bits;
    logic [31:0]           iterations;
    logic [31:0]           early_stop;
  } qstat_update_t;

  // Head descriptor class, used for queue eligibility
  typedef enum logic [1:0] {
    HEAD_DECODE = 2'd0,
    HEAD_ENCODE = 2'd1,
    HEAD_ERROR  = 2'd2
  } head_class_e;

  // QPP seeds in quotient and remainder form (see the architecture, QPP address unit)
  typedef struct packed {
    logic [SisoMax-1:0][SisoIdW-1:0] lane_q0;
    logic [SisoMax-1:0][SisoIdW-1:0] lane_c;
    logic [SisoIdW-1:0] delta_q0;
    logic [KW-1:0] delta_r0;
    logic [SisoIdW-1:0] second_q;
    logic [KW-1:0] second_r;
  } qpp_seed_t;

  // ARP seeds of the duo-binary code, in quotient and remainder form over M = N/P
  // The increment d(c) takes couple j to couple j + 1 for j mod 4 = c. The encoder
  // gets its own seed prepared with P = 1 and M = N.
  typedef struct packed {
    // t·P0 mod P for lane t below P, 0 above
    logic [SisoMax-1:0][SisoIdW-1:0] lane_q0;
    // d(c) / M for c = 0 to 3
    logic [3:0][SisoIdW-1:0] increment_q;
    // d(c) mod M for c = 0 to 3
    logic [3:0][DbNW-1:0] increment_r;
  } arp_seed_t;

  // QPP address unit state for one radix-4 step pair (steps t and t+1, t even)
  typedef struct packed {
    logic [KW-1:0] step;
    logic [KW-1:0] rem;
    logic [SisoIdW-1:0] delta_q;
    logic [KW-1:0] delta_r;
    logic [SisoMax-1:0][SisoIdW-1:0] lane_q;
  } qpp_state_t;

  // SISO engine timing: cycles from a window's last input to the output of its last radix-4 step
  localparam int unsigned SisoOutLat = 11;

  // Decode block context, prepared in a shadow slot and committed to the decoder. A
  // duo-binary block holds N in k, P0 and P1 in f1 and f2, and P, M and its windows in
  // couples, and its last window has 16 to 31 couples.
  typedef struct packed {
    code_e code;
    arp_seed_t arp;
    logic skip;
    logic [JobSlotW-1:0] slot;
    logic [KW-1:0] k;
    logic [LaneCountW-1:0] p;
    logic [GroupLogW-1:0] group_log;
    logic [KW-1:0] m;
    logic [WindowsW-1:0] windows;
    logic [4:0] last_window_r4;
    logic [KW-1:0] f1;
    logic [KW-1:0] f2;
    qpp_seed_t qpp;
    logic algo;
    logic [ScaleW-1:0] scale;
    logic [IterW-1:0] it_min;
    logic [IterW-1:0] it_max;
    logic [1:0] stop;
    logic [1:0] crc;
    logic [CrcW-1:0] crc_poly;
    logic [CbAddrW-1:0] cb_base;
    logic [AddrW-1:0] out_addr;
  } dec_cfg_t;

  // Rate recovery job, handed over in job order. A duo-binary job holds N in k and P and M in
  // couples, and periods are stored minus one as in the descriptor.
  typedef struct packed {
    code_e code;
    logic [DbPeriodMax-1:0] y_pattern;
    logic [DbPeriodMax-1:0] w_pattern;
    logic [$clog2(DbPeriodMax)-1:0] y_period;
    logic [$clog2(DbPeriodMax)-1:0] w_period;
    logic [DbNW-1:0] y_kept;
    logic [JobSlotW-1:0] slot;
    logic [KW-1:0] k;
    logic [KW-1:0] filler;
    logic [EW-1:0] e;
    logic [RvW-1:0] rv;
    logic [RowsW-1:0] rows;
    logic [NcbW-1:0] ncb;
    logic [NcbW-1:0] k0;
    logic [1:0] harq;
    logic [SubblockCols-1:0][4:0] colperm;
    logic [LaneCountW-1:0] p;
    logic [GroupLogW-1:0] group_log;
    logic [KW-1:0] m;
    logic [CbAddrW-1:0] cb_base;
    logic [AddrW-1:0] llr_addr;
    logic [AddrW-1:0] harq_in_addr;
    logic [AddrW-1:0] harq_out_addr;
  } rr_job_t;

  // Per-block decoder result, reported when the block retires
  typedef struct packed {
    logic [JobSlotW-1:0] slot;
    logic aborted;
    logic [IterW-1:0] iterations;
    logic crc_checked;
    logic crc_pass;
    logic dma_error;
    logic [7:0] dma_reason;
  } dec_result_t;

  // Rate recovery result, reported after the job's HARQ-out responses
  typedef struct packed {
    logic [JobSlotW-1:0] slot;
    logic aborted;
    logic dma_error;
    logic [7:0] dma_reason;
    logic harq_partial;
  } rr_result_t;

  // Encode job, handed over in acceptance order; ncb is as in the descriptor (0 for Kw). A
  // duo-binary job holds N in k and P0 and P1 in f1 and f2, its ARP seed is prepared with
  // P = 1 and M = N, and y_kept counts the couples whose Y is kept.
  typedef struct packed {
    code_e code;
    arp_seed_t arp;
    logic [2:0] n_mod7;
    logic [DbPeriodMax-1:0] y_pattern;
    logic [DbPeriodMax-1:0] w_pattern;
    logic [DbPeriodW-1:0] y_period;
    logic [DbPeriodW-1:0] w_period;
    logic [DbNW-1:0] y_kept;
    logic [EncSlotW-1:0] slot;
    logic [KW-1:0] k;
    logic [KW-1:0] filler;
    logic [KW-1:0] f1;
    logic [KW-1:0] f2;
    logic [EW-1:0] e;
    logic [RvW-1:0] rv;
    logic [NcbW-1:0] ncb;
    logic [SubblockCols-1:0][4:0] colperm;
    logic [AddrW-1:0] in_addr;
    logic [AddrW-1:0] out_addr;
  } enc_job_t;

  // Encode job result, reported in job order after the output's B responses
  typedef struct packed {
    logic [EncSlotW-1:0] slot;
    logic aborted;
    logic dma_error;
    logic [7:0] dma_reason;
  } enc_result_t;

  // Twelve tail LLRs of one block: systematic and parity of both constituents
  typedef struct packed {
    logic [TailSteps-1:0][ChW-1:0] par2;
    logic [TailSteps-1:0][ChW-1:0] sys2;
    logic [TailSteps-1:0][ChW-1:0] par1;
    logic [TailSteps-1:0][ChW-1:0] sys1;
  } tail_llr_t;

  // Default LTE inter-column permutation of the sub-block interleaver
  localparam logic [SubblockCols-1:0][4:0] ColPermDefault = {
    5'd31,
    5'd15,
    5'd23,
    5'd7,
    5'd27,
    5'd11,
    5'd19,
    5'd3,
    5'd29,
    5'd13,
    5'd21,
    5'd5,
    5'd25,
    5'd9,
    5'd17,
    5'd1,
    5'd30,
    5'd14,
    5'd22,
    5'd6,
    5'd26,
    5'd10,
    5'd18,
    5'd2,
    5'd28,
    5'd12,
    5'd20,
    5'd4,
    5'd24,
    5'd8,
    5'd16,
    5'd0
  };

  // Radix-4 trellis helpers of the SISO engine
  // A symbol is 2·u0 + u1 and a branch label is 8·u0 + 4·z0 + 2·u1 + z1.
  localparam int unsigned R4Symbols = 4;
  localparam int unsigned R4Labels = 16;
  localparam int unsigned R4GammaW = 9;
  localparam int unsigned R4Pairs = 6;
  localparam int unsigned R4PairFirst[R4Pairs] = '{0, 2, 0, 0, 1, 1};
  localparam int unsigned R4PairSecond[R4Pairs] = '{1, 3, 2, 3, 2, 3};

  function automatic int unsigned trellis_next(int unsigned state, int unsigned u);
    return 4 * (u ^ ((state >> 1) & 1) ^ (state & 1)) + (state >> 1);
  endfunction

  function automatic int unsigned trellis_parity(int unsigned state, int unsigned u);
    return u ^ ((state >> 2) & 1) ^ ((state >> 1) & 1);
  endfunction

  function automatic int unsigned r4_end_state(int unsigned state, int unsigned symbol);
    return trellis_next(trellis_next(state, symbol >> 1), symbol & 1);
  endfunction

  function automatic int unsigned r4_label(int unsigned state, int unsigned symbol);
    int unsigned middle;
    middle = trellis_next(state, symbol >> 1);
    return 8 * (symbol >> 1) + 4 * trellis_parity(
        state, symbol >> 1
    ) + 2 * (symbol & 1) + trellis_parity(
        middle, symbol & 1
    );
  endfunction

  // Neighbour i of a state, two steps back for alpha and two steps ahead for beta
  function automatic int unsigned r4_neighbour(bit backward, int unsigned state, int unsigned i);
    return backward ? 2 * i + state / 4 : 4 * (state % 2) + i;
  endfunction

  function automatic int unsigned r4_path_label(bit backward, int unsigned state, int unsigned i);
    int unsigned from;
    int unsigned to;
    int unsigned label;
    from = backward ? state : r4_neighbour(backward, state, i);
    to = backward ? r4_neighbour(backward, state, i) : state;
    label = 0;
    for (int unsigned symbol = 0; symbol < R4Symbols; symbol++) begin
      if (r4_end_state(from, symbol) == to) label = r4_label(from, symbol);
    end
    return label;
  endfunction

  // Duo-binary trellis helpers of the SISO engine
  // A symbol is z = 2·A + B and a gamma label is 4·z + 2·y + w.
  localparam int unsigned DbAprValues = 3;
  localparam int unsigned DbSumW = 8;
  localparam int signed DbSumMax = 127;
  localparam int unsigned DbGammaSpread = 160;
  // Extrinsic half of a SISO port: three 8-bit duo-binary values span both halves
  localparam int unsigned ExtHalfW = 12;

  function automatic int unsigned db_next(int unsigned state, int unsigned symbol);
    int unsigned a;
    int unsigned b;
    int unsigned s1;
    int unsigned s2;
    int unsigned s3;
    int unsigned feedback;
    a = symbol >> 1;
    b = symbol & 1;
    s1 = (state >> 2) & 1;
    s2 = (state >> 1) & 1;
    s3 = state & 1;
    feedback = a ^ b ^ s1 ^ s3;
    return 4 * feedback + 2 * (s1 ^ b) + (s2 ^ b);
  endfunction

  function automatic int unsigned db_label(int unsigned state, int unsigned symbol);
    int unsigned s2;
    int unsigned s3;
    int unsigned feedback;
    s2 = (state >> 1) & 1;
    s3 = state & 1;
    feedback = db_next(state, symbol) >> 2;
    return 4 * symbol + 2 * (feedback ^ s2 ^ s3) + (feedback ^ s3);
  endfunction

  function automatic int unsigned db_predecessor(int unsigned state, int unsigned symbol);
    int unsigned found;
    found = 0;
    for (int unsigned from = 0; from < NumStates; from ++) begin
      if (db_next(from, symbol) == state) found = from;
    end
    return found;
  endfunction

  // Neighbour for symbol i, the predecessor for alpha and the successor for beta
  function automatic int unsigned db_neighbour(bit backward, int unsigned state, int unsigned i);
    return backward ? db_next(state, i) : db_predecessor(state, i);
  endfunction

  function automatic int unsigned db_path_label(bit backward, int unsigned state, int unsigned i);
    return backward ? db_label(state, i) : db_label(db_predecessor(state, i), i);
  endfunction


  // Lanes of a block: the largest p up to the engine count with 2p dividing K and K/p >= 32
  function automatic int unsigned lanes_for(int unsigned k, int unsigned num_siso);
    for (int unsigned p = num_siso; p > 1; p--) begin
      if ((k % (2 * p)) == 0 && (k / p) >= WindowSteps) return p;
    end
    return 1;
  endfunction

  // Words per bank of one block in the lane-parallel layout
  function automatic int unsigned region_words(int unsigned k, int unsigned num_siso);
    int unsigned p;
    p = lanes_for(k, num_siso);
    return ((k / p / 2 - 1) / num_siso + 1) * p;
  endfunction

  // Chunks of 32 decisions, indexed by (chunk of a sub-block, sub-block)
  function automatic int unsigned hd_chunks(int unsigned k, int unsigned num_siso);
    int unsigned p;
    p = lanes_for(k, num_siso);
    return ((k / p + 31) / 32) * p;
  endfunction

  // Boundary words per bank: the P windows of one window index share a row of banks
  function automatic int unsigned boundary_words(int unsigned k, int unsigned num_siso);
    int unsigned p;
    p = lanes_for(k, num_siso);
    return ((k / p / WindowSteps) * p + num_siso - 1) / num_siso;
  endfunction

  // Store sizes of a build, the worst case over every legal K
  function automatic int unsigned ext_bank_words(int unsigned num_siso);
    int unsigned most;
    most = 0;
    for (int unsigned k = KMin; k <= KMax; k += 8) begin
      if (region_words(k, num_siso) > most) most = region_words(k, num_siso);
    end
    return most;
  endfunction

  function automatic int unsigned hd_words(int unsigned num_siso);
    int unsigned most;
    most = 0;
    for (int unsigned k = KMin; k <= KMax; k += 8) begin
      if (hd_chunks(k, num_siso) > most) most = hd_chunks(k, num_siso);
    end
    return most;
  endfunction

  function automatic int unsigned bnd_words(int unsigned num_siso);
    int unsigned most;
    most = 0;
    for (int unsigned k = KMin; k <= KMax; k += 8) begin
      if (boundary_words(k, num_siso) > most) most = boundary_words(k, num_siso);
    end
    return most;
  endfunction

  // Code block pool: two of the largest blocks plus an eighth of one for short blocks
  function automatic int unsigned cb_pool_words(int unsigned num_siso);
    return 2 * ext_bank_words(num_siso) + ext_bank_words(num_siso) / 8;
  endfunction

  // Blocks that decode at once (Q). A block takes an aligned group of G engines, G from
  // S/Q to S, and the engines S/Q·j to S/Q·j + S/Q - 1 form segment j.
  function automatic int unsigned pack_segments(int unsigned num_siso);
    return (num_siso >= 16) ? 4 : 2;
  endfunction

  // Largest code block region of a packed block (G below S): a (Q + 2)-th of the pool
  function automatic int unsigned region_cap_words(int unsigned num_siso);
    return cb_pool_words(num_siso) / (pack_segments(num_siso) + 2);
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
