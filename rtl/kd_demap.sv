// Gray max-log soft demapper and AXI4-Stream beat former.
module kd_demap
  import kd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input kd_sym_t [NPOL-1:0][P-1:0] cpr_demap_data,
    input kd_sb_t                    cpr_demap_sb,
    // verilator lint_off UNUSEDSIGNAL
    // Only the mode and LLR fields of the shared configuration are used here.
    input kd_cfg_t                   ctrl_all_cfg,
    // verilator lint_on UNUSEDSIGNAL

    input logic                         frame_demap_swap,
    input logic                         frame_demap_conj,
    input logic [NPOL-1:0][SCALE_W-1:0] frame_demap_scale,
    input logic                         frame_demap_locked,

    output logic                                demap_out_tvalid,
    output logic [NPOL*P*LLR_PER_SYM*LLR_W-1:0] demap_out_tdata,
    output logic [                     2*P+1:0] demap_out_tuser,
    output logic                                demap_ctrl_commit_done
);

  localparam int DIM_W = SYM_W + 1;  // conjugation can negate -4096
  localparam int MAG_W = SYM_W;  // magnitude of one coordinate, up to 4096
  localparam int NDIM = 2;  // I and Q
  localparam int ROUND_SHIFT = 14;
  localparam int EDGE_PRODUCT_W = SCALE_W + MAG_W;
  localparam int SUM_W = MAG_W + SCALE_W + 1;
  localparam logic [MAG_W-1:0] INNER_EDGE = MAG_W'(512);

  typedef logic signed [DIM_W-1:0] dim_t;
  typedef logic [MAG_W-1:0] magnitude_t;

  // ACTIVE CONFIGURATION
  logic               cfg_mode_16qam;
  logic               cfg_scale_auto;
  logic [SCALE_W-1:0] cfg_scale;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_mode_16qam <= 1'b0;
      cfg_scale_auto <= 1'b0;
      cfg_scale      <= kd_regs_pkg::LLR_SCALE_RESET;
    end else if (cpr_demap_sb.commit) begin
      cfg_mode_16qam <= ctrl_all_cfg.mode_16qam;
      cfg_scale_auto <= ctrl_all_cfg.llr_scale_auto;
      cfg_scale      <= ctrl_all_cfg.llr_scale;
    end
  end

  // SIDEBAND
  kd_sb_t demap_sb_s1;
  kd_sb_t demap_sb_s2;
  kd_sb_t demap_sb_s3;
  kd_sb_t demap_sb_s4;
  logic   demap_locked_s1;
  logic   demap_locked_s2;
  logic   demap_locked_s3;
  logic   demap_locked_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_sb_s1     <= SB_IDLE;
      demap_sb_s2     <= SB_IDLE;
      demap_sb_s3     <= SB_IDLE;
      demap_sb_s4     <= SB_IDLE;
      demap_locked_s1 <= 1'b0;
      demap_locked_s2 <= 1'b0;
      demap_locked_s3 <= 1'b0;
      demap_locked_s4 <= 1'b0;
    end else begin
      demap_sb_s1     <= cpr_demap_sb;
      demap_sb_s2     <= demap_sb_s1;
      demap_sb_s3     <= demap_sb_s2;
      demap_sb_s4     <= demap_sb_s3;
      demap_locked_s1 <= frame_demap_locked;
      demap_locked_s2 <= demap_locked_s1;
      demap_locked_s3 <= demap_locked_s2;
      demap_locked_s4 <= demap_locked_s3;
    end
  end

  // STAGE 1: SWAP AND CONJUGATION
  // The scale is indexed by the CPR polarization, so it moves with the data.
  dim_t [NPOL-1:0][      P-1:0][NDIM-1:0] demap_dim_s1;
  logic [NPOL-1:0][SCALE_W-1:0]           demap_frame_scale_s1;

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      automatic int source = frame_demap_swap ? NPOL - 1 - pol : pol;
      demap_frame_scale_s1[pol] <= frame_demap_scale[source];
      for (int lane = 0; lane < P; lane++) begin
        automatic dim_t re = DIM_W'(cpr_demap_data[source][lane].re);
        automatic dim_t im = DIM_W'(cpr_demap_data[source][lane].im);
        demap_dim_s1[pol][lane][0] <= re;
        demap_dim_s1[pol][lane][1] <= frame_demap_conj ? -im : im;
      end
    end
  end

  // STAGE 2: MAGNITUDES
  // Only the magnitude goes on to the multipliers. The sign and the side of the inner edge
  // select how the scaled magnitude forms each LLR.
  magnitude_t [NPOL-1:0][      P-1:0][NDIM-1:0] demap_magnitude_s2;
  logic       [NPOL-1:0][      P-1:0][NDIM-1:0] demap_negative_s2;
  logic       [NPOL-1:0][      P-1:0][NDIM-1:0] demap_outer_s2;
  logic       [NPOL-1:0][SCALE_W-1:0]           demap_scale_s2;
  logic                                         demap_mode_16qam_s2;
  logic                                         demap_mode_16qam_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_mode_16qam_s2 <= 1'b0;
      demap_mode_16qam_s3 <= 1'b0;
    end else begin
      demap_mode_16qam_s2 <= cfg_mode_16qam;
      demap_mode_16qam_s3 <= demap_mode_16qam_s2;
    end
  end

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      demap_scale_s2[pol] <= cfg_scale_auto ? demap_frame_scale_s1[pol] : cfg_scale;
      for (int lane = 0; lane < P; lane++) begin
        for (int dim = 0; dim < NDIM; dim++) begin
          automatic dim_t value = demap_dim_s1[pol][lane][dim];
          automatic magnitude_t size = value[DIM_W-1] ? MAG_W'(-value) : MAG_W'(value);
          demap_magnitude_s2[pol][lane][dim] <= size;
          demap_negative_s2[pol][lane][dim]  <= value[DIM_W-1];
          demap_outer_s2[pol][lane][dim]     <= cfg_mode_16qam && size > INNER_EDGE;
        end
      end
    end
  end

  // STAGE 3: EDGE OFFSETS
  // The scaled inner edge is shared by every lane of a polarization. The offsets carry the
  // rounding constant, and the inner one also the +1 that turns ~a into -a.
  logic [NPOL-1:0][SUM_W-1:0] demap_outer_offset_s3;
  logic [NPOL-1:0][SUM_W-1:0] demap_inner_offset_s3;

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      automatic
      logic [EDGE_PRODUCT_W-1:0]
      edge_product = EDGE_PRODUCT_W'(demap_scale_s2[pol]) * EDGE_PRODUCT_W'(INNER_EDGE);
      demap_outer_offset_s3[pol] <= SUM_W'(1 << (ROUND_SHIFT - 1)) - SUM_W'(edge_product);
      demap_inner_offset_s3[pol] <= SUM_W'(1 << (ROUND_SHIFT - 1)) + SUM_W'(edge_product) + 1'b1;
    end
  end

  // STAGES 3 AND 4: SCALE, ROUND AND SATURATE
  kd_llr_t [NPOL-1:0][P-1:0][LLR_PER_SYM-1:0] demap_llr_s4;

  for (genvar pol = 0; pol < NPOL; pol++) begin : g_pol
    for (genvar lane = 0; lane < P; lane++) begin : g_lane
      kd_demap_symbol u_symbol (
          .clk                  (clk),
          .demap_magnitude_s2   (demap_magnitude_s2[pol][lane]),
          .demap_negative_s2    (demap_negative_s2[pol][lane]),
          .demap_outer_s2       (demap_outer_s2[pol][lane]),
          .demap_scale_s2       (demap_scale_s2[pol]),
          .demap_mode_16qam_s3  (demap_mode_16qam_s3),
          .demap_outer_offset_s3(demap_outer_offset_s3[pol]),
          .demap_inner_offset_s3(demap_inner_offset_s3[pol]),
          .demap_llr_s4         (demap_llr_s4[pol][lane])
      );
    end
  end

  // STAGE 5: OUTPUT BEAT
  logic [P-1:0] demap_sf_start_s4;
  logic [P-1:0] demap_known_s4;

  always_comb begin
    for (int lane = 0; lane < P; lane++) begin
      automatic logic [SF_POS_W-1:0] position = demap_sb_s4.pos + SF_POS_W'(lane);
      demap_sf_start_s4[lane] = demap_sb_s4.pos_valid && (position == '0);
      demap_known_s4[lane] = demap_sb_s4.pos_valid
                          && ((position < SF_POS_W'(TRAIN_LEN))
                              || (position[$clog2(PILOT_SPACING)-1:0] == '0));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_out_tvalid       <= 1'b0;
      demap_out_tuser        <= '0;
      demap_ctrl_commit_done <= 1'b0;
    end else begin
      demap_out_tvalid <= demap_sb_s4.valid;
      demap_out_tuser <= {demap_sb_s4.tag, demap_locked_s4, demap_known_s4, demap_sf_start_s4};
      demap_ctrl_commit_done <= demap_sb_s4.commit;
    end
  end

  // Words that are not clean leave as erasures.
  always_ff @(posedge clk) begin
    demap_out_tdata <= demap_sb_s4.clean ? demap_llr_s4 : '0;
  end

endmodule
