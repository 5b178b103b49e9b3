// Prediction front end of one SATD engine. A job's neighbouring samples are gathered from
// the macroblock arrays, filtered for Intra8x8, and turned into the 4x4 prediction that
// goes to the engine together with the matching source block.
module kul_ipe_pred
  import kul_ipe_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  job_t                          job_i,
  input  logic   [15:0][15:0][7:0]      src_i,
  input  logic   [ 1:0][ 7:0][7:0][7:0] chroma_src_i,
  input  logic   [23:0][ 7:0]           top_i,
  input  logic   [ 7:0]                 corner_i,
  input  logic   [15:0][ 7:0]           left_i,
  input  logic   [ 1:0][ 7:0][7:0]      chroma_top_i,
  input  logic   [ 1:0][ 7:0][7:0]      chroma_left_i,
  input  logic                          mb_left_i,
  input  logic                          mb_up_i,
  input  logic                          mb_up_left_i,
  input  logic                          mb_up_right_i,
  input  logic   [ 7:0]                 dc16_i,
  input  logic   [ 1:0][ 3:0][7:0]      chroma_dc_i,
  input  plane_t                        plane_a_i,
  input  plane_t [15:0]                 plane_b_i,
  input  plane_t [15:0]                 plane_c_i,
  input  plane_t [ 1:0]                 chroma_a_i,
  input  plane_t [ 1:0][ 7:0]           chroma_b_i,
  input  plane_t [ 1:0][ 7:0]           chroma_c_i,
  output logic                          valid_o,
  output job_t                          job_o,
  output blk4_t                         src_o,
  output blk4_t                         pred_o
);

  refs_t refs;
  refs_t gather_q;
  refs_t filter_q;
  job_t  gather_job;
  job_t  gather_job_q;
  job_t  filter_job_q;
  job_t  pred_job_q;
  blk4_t pred;
  blk4_t src;
  blk4_t pred_q;
  blk4_t src_q;

  // Gather the neighbours of a 4x4 or 8x8 block
  always_comb begin
    logic [1:0] bx;
    logic [1:0] by;
    logic n8;
    int size;
    int col;
    refs = '0;
    gather_job = job_i;
    n8 = (job_i.kind == JobI8);
    if (n8) begin
      bx = {job_i.blk[0], 1'b0};
      by = {job_i.blk[1], 1'b0};
    end else begin
      bx = {job_i.blk[2], job_i.blk[0]};
      by = {job_i.blk[3], job_i.blk[1]};
    end
    size = n8 ? 8 : 4;

    for (int k = 0; k < 16; k++) begin
      col = 4 * int'(bx) + k;
      if (by == 2'd0) refs.top[k] = (col < 24) ? top_i[col] : 8'd0;
      else refs.top[k] = (col < 16) ? src_i[4*int'(by)-1][col] : 8'd0;
    end
    for (int k = 0; k < 8; k++) begin
      if (k < size) begin
        if (bx == 2'd0) refs.left[k] = left_i[4*int'(by)+k];
        else refs.left[k] = src_i[4*int'(by)+k][4*int'(bx)-1];
      end
    end
    if (bx == 2'd0 && by == 2'd0) refs.corner = corner_i;
    else if (bx == 2'd0) refs.corner = left_i[4*int'(by)-1];
    else if (by == 2'd0) refs.corner = top_i[4*int'(bx)-1];
    else refs.corner = src_i[4*int'(by)-1][4*int'(bx)-1];

    refs.up = (by != 2'd0) || mb_up_i;
    refs.lf = (bx != 2'd0) || mb_left_i;
    if (bx == 2'd0 && by == 2'd0) refs.ul = mb_up_left_i;
    else if (bx == 2'd0) refs.ul = mb_left_i;
    else if (by == 2'd0) refs.ul = mb_up_i;
    else refs.ul = 1'b1;

    // Upper-right: blocks on the right of an 8x8 quadrant's lower half never have it
    if (n8) begin
      case (job_i.blk[1:0])
        2'd0: refs.ur = mb_up_i;
        2'd1: refs.ur = mb_up_right_i;
        2'd2: refs.ur = 1'b1;
        default: refs.ur = 1'b0;
      endcase
    end else begin
      case (job_i.blk)
        4'd3, 4'd7, 4'd11, 4'd13, 4'd15: refs.ur = 1'b0;
        4'd5: refs.ur = mb_up_right_i;
        4'd0, 4'd1, 4'd4: refs.ur = mb_up_i;
        default: refs.ur = 1'b1;
      endcase
    end
    if (refs.up && !refs.ur) begin
      for (int k = 0; k < 16; k++) begin
        if (k >= size) refs.top[k] = refs.top[size-1];
      end
    end

    case (job_i.kind)
      JobI4, JobI8: gather_job.allowed = nxn_allowed(job_i.mode, refs.up, refs.lf, refs.ul);
      JobI16: gather_job.allowed = i16_allowed(job_i.mode, mb_up_i, mb_left_i, mb_up_left_i);
      JobChroma: gather_job.allowed = chroma_allowed(job_i.mode, mb_up_i, mb_left_i, mb_up_left_i);
    endcase
  end

  // Prediction and source of the block
  always_comb begin
    logic [7:0] dc;
    int ox;
    int oy;
    int cx;
    int cy;
    pred = '0;
    src  = '0;
    ox   = 0;
    oy   = 0;
    cx   = 0;
    cy   = 0;
    dc   = nxn_dc(filter_q, filter_job_q.kind == JobI8);
    case (filter_job_q.kind)
      JobI4: begin
        ox = 4 * int'({filter_job_q.blk[2], filter_job_q.blk[0]});
        oy = 4 * int'({filter_job_q.blk[3], filter_job_q.blk[1]});
        for (int y = 0; y < 4; y++) begin
          for (int x = 0; x < 4; x++) begin
            pred[y][x] = nxn_sample(filter_q, 1'b0, filter_job_q.mode, x, y, dc);
          end
        end
      end
      JobI8: begin
        cx = 4 * int'(filter_job_q.sub[0]);
        cy = 4 * int'(filter_job_q.sub[1]);
        ox = 8 * int'(filter_job_q.blk[0]) + cx;
        oy = 8 * int'(filter_job_q.blk[1]) + cy;
        for (int y = 0; y < 4; y++) begin
          for (int x = 0; x < 4; x++) begin
            pred[y][x] = nxn_sample(filter_q, 1'b1, filter_job_q.mode, cx + x, cy + y, dc);
          end
        end
      end
      JobI16: begin
        ox = 4 * int'(filter_job_q.sub[1:0]);
        oy = 4 * int'(filter_job_q.sub[3:2]);
        for (int y = 0; y < 4; y++) begin
          for (int x = 0; x < 4; x++) begin
            case (filter_job_q.mode[1:0])
              2'd0: pred[y][x] = top_i[ox+x];
              2'd1: pred[y][x] = left_i[oy+y];
              2'd2: pred[y][x] = dc16_i;
              default: begin
                pred[y][x] = clip_pixel(
                    (int'(plane_a_i) + int'(plane_b_i[ox+x]) + int'(plane_c_i[oy+y])) >>> 5);
              end
            endcase
          end
        end
      end
      JobChroma: begin
        ox = 4 * int'(filter_job_q.sub[0]);
        oy = 4 * int'(filter_job_q.sub[1]);
        for (int y = 0; y < 4; y++) begin
          for (int x = 0; x < 4; x++) begin
            case (filter_job_q.mode[1:0])
              2'd0: pred[y][x] = chroma_dc_i[filter_job_q.comp][filter_job_q.sub[1:0]];
              2'd1: pred[y][x] = chroma_left_i[filter_job_q.comp][oy+y];
              2'd2: pred[y][x] = chroma_top_i[filter_job_q.comp][ox+x];
              default: begin
                pred[y][x] = clip_pixel((int'(chroma_a_i[filter_job_q.comp]) +
                    int'(chroma_b_i[filter_job_q.comp][ox+x]) +
                    int'(chroma_c_i[filter_job_q.comp][oy+y])) >>> 5);
              end
            endcase
          end
        end
      end
    endcase

    for (int y = 0; y < 4; y++) begin
      for (int x = 0; x < 4; x++) begin
        if (filter_job_q.kind == JobChroma) src[y][x] = chroma_src_i[filter_job_q.comp][oy+y][ox+x];
        else src[y][x] = src_i[oy+y][ox+x];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    gather_q <= refs;
    filter_q <= (gather_job_q.kind == JobI8) ? filter_refs(gather_q) : gather_q;
    pred_q <= pred;
    src_q <= src;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_job_q <= '0;
      filter_job_q <= '0;
      pred_job_q   <= '0;
    end else begin
      gather_job_q <= gather_job;
      filter_job_q <= gather_job_q;
      pred_job_q   <= filter_job_q;
    end
  end

  assign valid_o = pred_job_q.valid;
  assign job_o   = pred_job_q;
  assign src_o   = src_q;
  assign pred_o  = pred_q;

endmodule
