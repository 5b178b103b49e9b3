// Bit items of kul_nal: the parameter sets, SEI and slice header one per step, the
// fields of kul_ec and the closing bits of an RBSP.
module kul_nal_items
  import kul_pkg::*;
  import kul_cavlc_pkg::*;
(
  input  nal_header_e        header_i,
  input  logic        [ 4:0] step_i,
  input  pic_t               pic_i,
  input  logic        [23:0] init_cpb_delay_i,
  input  mb_addr_t           first_mb_i,
  input  qp_t                slice_qp_i,
  input  logic        [ 2:0] bit_pos_i,
  input  bit_field_t         field_i,
  input  logic        [16:0] check_run_i,
  input  logic               keep_i,
  output nal_item_t          item_o,
  output logic               last_o,
  output nal_item_t          field_item_o,
  output nal_item_t          trailing_o
);

  // rbsp_trailing_bits, a one and zeros to the byte boundary
  nal_item_t trailing;
  logic [2:0] align_len;

  assign trailing   = fixed_item(32'd1 << (4'd7 - 4'(bit_pos_i)), 32'd8 - 32'(bit_pos_i));
  assign trailing_o = trailing;
  assign align_len  = 3'd0 - bit_pos_i;

  // Fields from kul_ec
  always_comb begin
    field_item_o = '0;
    case (field_i.kind)
      FieldData: begin
        if (field_i.len != '0) begin
          field_item_o = '{
              used: 1'b1,
              keep: keep_i,
              ctl: CtlData,
              bits: field_i.bits,
              len: field_i.len
          };
        end else if (bit_pos_i != '0) begin
          // pcm_alignment_zero_bit up to the byte boundary
          field_item_o = fixed_item('0, 32'(align_len));
          field_item_o.keep = keep_i;
        end
      end
      FieldMbEnd: begin
        field_item_o = '{
            used: 1'b1,
            keep: keep_i,
            ctl: CtlCheck,
            bits: 32'(check_run_i),
            len: 6'd0
        };
      end
      FieldSliceEnd: field_item_o = trailing;
      default: ;
    endcase
  end

  // Sequence parameters derived from the picture context
  logic [MbXWidth:0] width_mbs;
  logic [MbYWidth:0] height_mbs;
  logic cropping;
  logic [31:0] crop_right;
  logic [31:0] crop_bottom;
  logic idr;
  logic rc;

  assign width_mbs = pic_i.width_mbs;
  assign height_mbs = pic_i.height_mbs;
  assign crop_right = (32'({width_mbs, 4'd0}) - 32'(pic_i.cmd.seq.width)) >> 1;
  assign crop_bottom = (32'({height_mbs, 4'd0}) - 32'(pic_i.cmd.seq.height)) >> 1;
  assign cropping = (crop_right != '0) || (crop_bottom != '0);
  assign idr = pic_i.cmd.frame.idr;
  assign rc = pic_i.cmd.seq.rc_enable;

  // Header items by step
  nal_item_t item;
  logic last_step;

  always_comb begin
    item = '0;
    last_step = 1'b0;
    case (header_i)
      HeaderSps: begin
        case (step_i)
          5'd0:  item = nal_item(8'h67);
          5'd1:  item = fixed_item(32'({8'd100, 8'd0, 8'd51}), 24);
          5'd2:  item = fixed_item(32'hacb4, 16);
          5'd3:  item = ue_item(32'(width_mbs) - 32'd1);
          5'd4:  item = ue_item(32'(height_mbs) - 32'd1);
          5'd5:  item = fixed_item({29'd0, 2'b11, cropping}, 3);
          5'd6:  if (cropping) item = ue_item('0);
          5'd7:  if (cropping) item = ue_item(crop_right);
          5'd8:  if (cropping) item = ue_item('0);
          5'd9:  if (cropping) item = ue_item(crop_bottom);
          5'd10: item = fixed_item(32'h21, 6);
          5'd11: item = fixed_item(32'(pic_i.cmd.seq.fps_den), 32);
          5'd12: item = fixed_item({15'd0, pic_i.cmd.seq.fps_num, 1'b0}, 32);
          5'd13: item = fixed_item({31'd1, rc}, 2);
          5'd14: if (rc) item = fixed_item(32'h100, 9);
          5'd15: if (rc) item = ue_item((pic_i.cmd.seq.bitrate >> 6) - 32'd1);
          5'd16: if (rc) item = ue_item((pic_i.cmd.seq.cpb_size >> 4) - 32'd1);
          5'd17: if (rc) item = fixed_item(32'({1'b1, 5'd23, 5'd23, 5'd23, 5'd24}), 21);
          5'd18: item = fixed_item('0, rc ? 4 : 3);
          default: begin
            item = trailing;
            last_step = 1'b1;
          end
        endcase
      end

      HeaderPps: begin
        case (step_i)
          5'd0: item = nal_item(8'h68);
          5'd1: item = fixed_item(32'hce3, 12);
          5'd2: item = se_item(16'(pic_i.cmd.seq.chroma_qp_offset));
          5'd3: item = fixed_item(32'h12, 5);
          5'd4: item = se_item(16'(pic_i.cmd.seq.chroma_qp_offset));
          default: begin
            item = trailing;
            last_step = 1'b1;
          end
        endcase
      end

      HeaderSei: begin
        case (step_i)
          5'd0: item = nal_item(8'h06);
          5'd1: if (idr) item = fixed_item(32'h0007, 16);
          5'd2: if (idr) item = fixed_item({7'd0, 1'b1, init_cpb_delay_i}, 25);
          5'd3: if (idr) item = fixed_item(32'h40, 31);
          5'd4: item = fixed_item(32'h0106, 16);
          5'd5: item = fixed_item(32'({pic_i.pics_since_idr, 1'b0}), 24);
          5'd6: item = fixed_item('0, 24);
          default: begin
            item = trailing;
            last_step = 1'b1;
          end
        endcase
      end

      HeaderSlice: begin
        case (step_i)
          5'd0: item = nal_item(idr ? 8'h65 : 8'h61);
          5'd1: item = ue_item(32'(first_mb_i));
          5'd2: item = ue_item(pic_i.p_pic ? 32'd0 : 32'd2);
          5'd3: item = fixed_item(32'({27'd1, pic_i.frame_num}), 5);
          5'd4: if (idr) item = ue_item(32'(pic_i.idr_pic_id));
          5'd5: if (pic_i.p_pic) item = fixed_item('0, 2);
          5'd6: item = fixed_item('0, idr ? 2 : 1);
          5'd7: item = se_item(16'(slice_qp_i) - 16'sd26);
          5'd8: item = ue_item(32'(pic_i.cmd.seq.deblock_disable));
          5'd9: if (!pic_i.cmd.seq.deblock_disable) item = se_item(16'(pic_i.cmd.seq.alpha_offset_div2));
          default: begin
            if (!pic_i.cmd.seq.deblock_disable) item = se_item(16'(pic_i.cmd.seq.beta_offset_div2));
            last_step = 1'b1;
          end
        endcase
      end

      default: ;
    endcase
  end

  assign item_o = item;
  assign last_o = last_step;

endmodule
