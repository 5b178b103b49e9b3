// Kullu-AVC shared types, configuration and constants
package kul_pkg;

  // Bus and field widths
  localparam int unsigned AxiAddrWidth = 40;
  localparam int unsigned AxiDataWidth = 128;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned AxiIdWidth = 4;
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;
  localparam int unsigned AxisPixWidth = 32;
  localparam int unsigned AxisBsWidth = 32;

  localparam int unsigned MbAddrWidth = 16;
  localparam int unsigned MbXWidth = 8;
  localparam int unsigned MbYWidth = 8;
  localparam int unsigned EpochWidth = 3;
  localparam int unsigned QpWidth = 6;
  localparam int unsigned MvWidth = 12;
  localparam int unsigned CostWidth = 20;
  localparam int unsigned LevelWidth = 16;
  localparam int unsigned WinPixels = 48;

  // AXI IDs of the DMA clients
  localparam logic [AxiIdWidth-1:0] ArIdSource = 4'd0;
  localparam logic [AxiIdWidth-1:0] ArIdReference = 4'd1;
  localparam logic [AxiIdWidth-1:0] AwIdRecon = 4'd0;
  localparam logic [AxiIdWidth-1:0] AwIdBitstream = 4'd1;

  // Fixed pipeline constants shared by units and the reference model
  localparam int unsigned WinRdLatency = 2;
  localparam int unsigned SrcBeats = 24;
  localparam int unsigned SearchBeats = 28;
  localparam int unsigned MaxMbBits = 3200;

  // Underflow guard of rate control
  localparam int unsigned RcForceInFlightBits = 3300;
  localparam int unsigned RcForceOverheadBits = 1024;
  localparam int unsigned RcSliceHeaderShift = 8;
  localparam int unsigned RcForcedSliceShift = 7;
  // Slices beyond the counted ones: a restart at the guarded macroblock and a close when
  // forcing starts
  localparam int unsigned RcSliceSpare = 2;
  // SLICE_MAX from which a slice that a restart ends holds more than 8 * SLICE_MAX / 9 bits
  localparam int unsigned RcRestartBoundMin = 800;

  // One configuration struct for both builds
  typedef struct packed {
    int unsigned max_width_mbs;
    int unsigned max_height_mbs;
    int unsigned max_mbs;
    int unsigned cmd_depth;
    int unsigned done_depth;
    int unsigned win_slots;
    int unsigned ime_candidates;
    int unsigned rd_outstanding;
    int unsigned wr_outstanding;
    int unsigned rc_lag;
    int unsigned stage_depth;
    int unsigned id_value;
    int unsigned intra_only;
  } cfg_t;

  localparam cfg_t EncCfg = '{
    max_width_mbs: 256,
    max_height_mbs: 144,
    max_mbs: 36864,
    cmd_depth: 4,
    done_depth: 4,
    win_slots: 20,
    ime_candidates: 32,
    rd_outstanding: 32,
    wr_outstanding: 8,
    rc_lag: 8,
    stage_depth: 2,
    id_value: 32'h4B41_0100,
    intra_only: 0
  };

  localparam cfg_t IntraCfg = '{
    max_width_mbs: 256,
    max_height_mbs: 144,
    max_mbs: 36864,
    cmd_depth: 4,
    done_depth: 4,
    win_slots: 0,
    ime_candidates: 0,
    rd_outstanding: 0,
    wr_outstanding: 0,
    rc_lag: 8,
    stage_depth: 2,
    id_value: 32'h4B41_0180,
    intra_only: 1
  };

  // Reduced configurations for the netlist checks, 64 pixels wide with the fewest window
  // slots that the refine reach allows. The logic of every unit is the same, only the
  // line buffers and the window shrink and the frame encoder searches with four lanes.
  localparam cfg_t EncSmallCfg = '{
    max_width_mbs: 4,
    max_height_mbs: 144,
    max_mbs: 576,
    cmd_depth: EncCfg.cmd_depth,
    done_depth: EncCfg.done_depth,
    win_slots: 12,
    ime_candidates: 4,
    rd_outstanding: EncCfg.rd_outstanding,
    wr_outstanding: EncCfg.wr_outstanding,
    rc_lag: EncCfg.rc_lag,
    stage_depth: EncCfg.stage_depth,
    id_value: EncCfg.id_value,
    intra_only: 0
  };

  localparam cfg_t IntraSmallCfg = '{
    max_width_mbs: 4,
    max_height_mbs: 144,
    max_mbs: 576,
    cmd_depth: IntraCfg.cmd_depth,
    done_depth: IntraCfg.done_depth,
    win_slots: 0,
    ime_candidates: 0,
    rd_outstanding: 0,
    wr_outstanding: 0,
    rc_lag: IntraCfg.rc_lag,
    stage_depth: IntraCfg.stage_depth,
    id_value: IntraCfg.id_value,
    intra_only: 1
  };

  // Scalar types
  typedef logic [AxiAddrWidth-1:0] addr_t;
  typedef logic [AxiDataWidth-1:0] beat_t;
  typedef logic [AxiStrbWidth-1:0] strb_t;
  typedef logic [MbAddrWidth-1:0] mb_addr_t;
  typedef logic [MbXWidth-1:0] mb_x_t;
  typedef logic [MbYWidth-1:0] mb_y_t;
  typedef logic [EpochWidth-1:0] epoch_t;
  typedef logic [QpWidth-1:0] qp_t;
  typedef logic [CostWidth-1:0] cost_t;
  typedef logic signed [MvWidth-1:0] mv_comp_t;
  typedef logic signed [LevelWidth-1:0] level_t;

  typedef struct packed {
    mv_comp_t y;
    mv_comp_t x;
  } mv_t;

  // APB
  typedef struct packed {
    logic [ApbAddrWidth-1:0] paddr;
    logic [2:0] pprot;
    logic psel;
    logic penable;
    logic pwrite;
    logic [ApbDataWidth-1:0] pwdata;
    logic [ApbDataWidth/8-1:0] pstrb;
  } apb_req_t;

  typedef struct packed {
    logic pready;
    logic [ApbDataWidth-1:0] prdata;
    logic pslverr;
  } apb_rsp_t;

  // AXI4
  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    addr_t addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } axi_ax_t;

  typedef struct packed {
    beat_t data;
    strb_t strb;
    logic last;
  } axi_w_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [1:0] resp;
  } axi_b_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    beat_t data;
    logic [1:0] resp;
    logic last;
  } axi_r_t;

  typedef struct packed {
    axi_ax_t aw;
    logic aw_valid;
    axi_w_t w;
    logic w_valid;
    logic b_ready;
    axi_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } axi_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic b_valid;
    axi_b_t b;
    logic ar_ready;
    logic r_valid;
    axi_r_t r;
  } axi_rsp_t;

  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;

  // AXI4-Stream (the intra build's pixel input and bitstream output)
  typedef struct packed {
    logic tvalid;
    logic [AxisPixWidth-1:0] tdata;
    logic tlast;
    logic tuser;
  } axis_pix_req_t;

  typedef struct packed {
    logic tready;
  } axis_pix_rsp_t;

  typedef struct packed {
    logic tvalid;
    logic [AxisBsWidth-1:0] tdata;
    logic [AxisBsWidth/8-1:0] tkeep;
    logic tlast;
    logic tuser;
  } axis_bs_req_t;

  typedef struct packed {
    logic tready;
  } axis_bs_rsp_t;

  // DMA clients: a command names a run of 16-byte beats
  typedef struct packed {
    addr_t addr;
    logic [7:0] len;
  } dma_cmd_t;

  typedef struct packed {
    logic cmd_valid;
    dma_cmd_t cmd;
    logic data_ready;
  } dma_rd_req_t;

  typedef struct packed {
    logic cmd_ready;
    logic data_valid;
    beat_t data;
    logic data_last;
    logic data_err;
  } dma_rd_rsp_t;

  typedef struct packed {
    logic cmd_valid;
    dma_cmd_t cmd;
    logic data_valid;
    beat_t data;
    strb_t strb;
    logic data_last;
    logic resp_ready;
  } dma_wr_req_t;

  typedef struct packed {
    logic cmd_ready;
    logic data_ready;
    logic resp_valid;
    logic resp_err;
  } dma_wr_rsp_t;

  // Sequence and per-picture parameters, shadowed together by a command push
  typedef struct packed {
    logic [12:0] width;
    logic [11:0] height;
    logic [15:0] src_pitch_luma;
    logic [15:0] src_pitch_chroma;
    logic rc_enable;
    logic [31:0] bitrate;
    logic [31:0] cpb_size;
    logic [15:0] fps_num;
    logic [15:0] fps_den;
    qp_t qp_min;
    qp_t qp_max;
    logic [3:0] qp_step;
    logic [15:0] slice_max_bytes;
    logic deblock_disable;
    logic signed [3:0] alpha_offset_div2;
    logic signed [3:0] beta_offset_div2;
    logic signed [4:0] chroma_qp_offset;
  } seq_params_t;

  typedef struct packed {
    addr_t src_luma_base;
    addr_t src_chroma_base;
    addr_t recon_base;
    addr_t ref_base;
    logic idr;
    // First command of a sequence: after reset or a stop, or with changed sequence registers
    logic seq_start;
    qp_t qp;
    logic [3:0] src_tag;
  } frame_params_t;

  typedef struct packed {
    seq_params_t seq;
    frame_params_t frame;
  } cmd_t;

  typedef enum logic [1:0] {
    DoneOk = 2'd0,
    DoneError = 2'd1,
    DoneAborted = 2'd2,
    DoneDiscarded = 2'd3
  } done_status_e;

  typedef struct packed {
    logic [31:0] bytes;
    logic [31:0] ring_offset;
    done_status_e status;
    logic cpb_underflow;
    qp_t avg_qp;
  } done_rec_t;

  // Picture context broadcast by kul_mb_ctrl, stable from picture start to done
  typedef struct packed {
    cmd_t cmd;
    logic [MbXWidth:0] width_mbs;
    logic [MbYWidth:0] height_mbs;
    logic [MbAddrWidth-1:0] num_mbs;
    logic p_pic;
    logic [3:0] frame_num;
    logic [15:0] idr_pic_id;
    // Twice this count is the 24-bit cpb_removal_delay
    logic [22:0] pics_since_idr;
  } pic_t;

  // Macroblock token carried through every stage
  typedef struct packed {
    mb_addr_t addr;
    mb_x_t x;
    mb_y_t y;
    mb_addr_t slice_first;
    qp_t qp;
    epoch_t epoch;
    logic forced;
    logic last;
  } mb_token_t;

  typedef struct packed {
    beat_t data;
    logic last;
  } mb_beat_t;

  // Motion search and refinement results
  typedef enum logic [1:0] {
    Part16x16 = 2'd0,
    Part16x8 = 2'd1,
    Part8x16 = 2'd2,
    Part8x8 = 2'd3
  } part_e;

  typedef struct packed {
    mb_token_t token;
    part_e part;
    mv_t [3:0] mv;
    cost_t cost;
  } ime_result_t;

  typedef struct packed {
    mb_token_t token;
    part_e part;
    mv_t [3:0] mv;
    cost_t cost;
    logic skip_valid;
    mv_t skip_mv;
    cost_t skip_cost;
  } fme_result_t;

  typedef struct packed {
    mb_token_t token;
    logic [15:0][3:0] i4_modes;
    cost_t i4_cost;
    logic [3:0][3:0] i8_modes;
    cost_t i8_cost;
    logic [1:0] i16_mode;
    cost_t i16_cost;
    logic [1:0] chroma_mode;
  } ipe_result_t;

  // Macroblock record: what was coded
  typedef enum logic [3:0] {
    MbPSkip = 4'd0,
    MbP16x16 = 4'd1,
    MbP16x8 = 4'd2,
    MbP8x16 = 4'd3,
    MbP8x8 = 4'd4,
    MbI4x4 = 4'd5,
    MbI8x8 = 4'd6,
    MbI16x16 = 4'd7,
    MbIPcm = 4'd8
  } mb_type_e;

  typedef struct packed {
    mb_token_t token;
    mb_type_e mb_type;
    logic transform_8x8;
    logic [1:0] i16_mode;
    logic [1:0] chroma_mode;
    logic [15:0][3:0] intra_modes;
    logic [15:0] prev_intra_flag;
    logic [15:0][2:0] rem_intra_mode;
    mv_t [3:0] mv;
    mv_t [3:0] mvd;
    logic [5:0] cbp;
    logic signed [6:0] qp_delta;
    qp_t qp_dbf;
    logic [15:0][4:0] luma_tc;
    logic [1:0][3:0][4:0] chroma_tc;
  } mb_rec_t;

  // Mode decision notice from kul_rec to the refine stage (skip candidate)
  typedef struct packed {
    mb_addr_t addr;
    logic intra;
    mv_t [3:0] mv;
  } md_notice_t;

  // Coefficient blocks from kul_rec to kul_ec, in syntax order
  typedef enum logic [2:0] {
    BlkLuma4x4 = 3'd0,
    BlkLumaDc = 3'd1,
    BlkLumaAc = 3'd2,
    BlkChromaDc = 3'd3,
    BlkChromaAc = 3'd4,
    BlkPcm = 3'd5
  } blk_kind_e;

  typedef struct packed {
    blk_kind_e kind;
    logic [4:0] index;
    level_t [15:0] level;
    logic last;
  } coef_blk_t;

  // Bit fields from kul_ec to kul_nal
  typedef enum logic [1:0] {
    FieldData = 2'd0,
    FieldSliceStart = 2'd1,
    FieldMbEnd = 2'd2,
    FieldSliceEnd = 2'd3
  } field_kind_e;

  typedef struct packed {
    field_kind_e kind;
    logic [31:0] bits;
    logic [5:0] len;
  } bit_field_t;

  // Commit of a macroblock's bits by kul_nal
  typedef struct packed {
    mb_addr_t addr;
    epoch_t epoch;
    logic [15:0] bits;
  } commit_t;

  // Reference window ports
  typedef struct packed {
    logic signed [MbXWidth+1:0] col;
    logic signed [12:0] row;
    logic chroma;
  } win_rd_cmd_t;

  typedef struct packed {
    logic lock_valid;
    mb_x_t lock_x;
    mb_y_t lock_y;
    logic rd_valid;
    win_rd_cmd_t rd;
  } win_req_t;

  typedef struct packed {
    logic lock_ready;
    logic rd_valid;
    logic [WinPixels-1:0][7:0] rd_data;
  } win_rsp_t;

  // Rate control QP request at issue
  typedef struct packed {
    mb_addr_t addr;
  } rc_qp_req_t;

  // Bitstream ring as seen by kul_nal
  typedef struct packed {
    addr_t base;
    logic [31:0] size;
    logic [31:0] rd_ptr;
  } ring_t;

  // Chroma QP mapping for QPc index 30..51
  function automatic qp_t chroma_qp(input int qp_index);
    int q;
    q = (qp_index < 0) ? 0 : (qp_index > 51) ? 51 : qp_index;
    if (q < 30) return qp_t'(q);
    case (q)
      30: return 6'd29;
      31: return 6'd30;
      32: return 6'd31;
      33: return 6'd32;
      34: return 6'd32;
      35: return 6'd33;
      36: return 6'd34;
      37: return 6'd34;
      38: return 6'd35;
      39: return 6'd35;
      40: return 6'd36;
      41: return 6'd36;
      42: return 6'd37;
      43: return 6'd37;
      44: return 6'd37;
      45: return 6'd38;
      46: return 6'd38;
      47: return 6'd38;
      48: return 6'd39;
      49: return 6'd39;
      50: return 6'd39;
      default: return 6'd39;
    endcase
  endfunction

  // Lambda for costs, round(sqrt(0.85 * 2^((qp - 12) / 3))), at least 1
  function automatic logic [6:0] lambda(input qp_t qp);
    case (qp)
      6'd17, 6'd18, 6'd19, 6'd20: return 7'd2;
      6'd21, 6'd22, 6'd23: return 7'd3;
      6'd24, 6'd25: return 7'd4;
      6'd26, 6'd27: return 7'd5;
      6'd28: return 7'd6;
      6'd29, 6'd30: return 7'd7;
      6'd31: return 7'd8;
      6'd32: return 7'd9;
      6'd33: return 7'd10;
      6'd34: return 7'd12;
      6'd35: return 7'd13;
      6'd36: return 7'd15;
      6'd37: return 7'd17;
      6'd38: return 7'd19;
      6'd39: return 7'd21;
      6'd40: return 7'd23;
      6'd41: return 7'd26;
      6'd42: return 7'd30;
      6'd43: return 7'd33;
      6'd44: return 7'd37;
      6'd45: return 7'd42;
      6'd46: return 7'd47;
      6'd47: return 7'd53;
      6'd48: return 7'd59;
      6'd49: return 7'd66;
      6'd50: return 7'd74;
      6'd51: return 7'd83;
      default: return 7'd1;
    endcase
  endfunction

  // Neighbour availability under the slice and picture rule
  function automatic logic avail_left(input mb_token_t t);
    return (t.x != '0) && ((t.addr - mb_addr_t'(1)) >= t.slice_first);
  endfunction

  function automatic logic avail_up(input mb_token_t t, input logic [MbXWidth:0] width_mbs);
    return (t.y != '0) && ({1'b0, t.addr} >= {1'b0, t.slice_first} + 17'(width_mbs));
  endfunction

  function automatic logic avail_up_right(input mb_token_t t, input logic [MbXWidth:0] width_mbs);
    return (t.y != '0) && ({1'b0, t.x} + 9'd1 < width_mbs) &&
        ({1'b0, t.addr} + 17'd1 >= {1'b0, t.slice_first} + 17'(width_mbs));
  endfunction

  function automatic logic avail_up_left(input mb_token_t t, input logic [MbXWidth:0] width_mbs);
    return (t.y != '0) && (t.x != '0) &&
        ({1'b0, t.addr} >= {1'b0, t.slice_first} + 17'(width_mbs) + 17'd1);
  endfunction

  // Median of three vector components
  function automatic mv_comp_t median3(input mv_comp_t a, input mv_comp_t b, input mv_comp_t c);
    logic ab;
    logic bc;
    logic ac;
    ab = a < b;
    bc = b < c;
    ac = a < c;
    if (ab == bc) return b;
    if (ab != ac) return a;
    return c;
  endfunction

endpackage
