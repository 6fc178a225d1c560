// Pilot correlation and energy at the phase-search output, for the noise estimate.
module kd_frame_pilot
  import kd_pkg::*;
  import kd_seq_pkg::*;
  import kd_frame_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input kd_sym_t [P-1:0] cpr_pilot_data,
    /* verilator lint_off UNUSEDSIGNAL */
    input kd_sb_t          cpr_pilot_sb,      // tag and commit are not used
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            frame_pilot_hold,  // loss of signal
    input logic            frame_pilot_pol,   // reference polarization, 1 = Y
    input logic            frame_pilot_conj,

    output logic                        pilot_frame_done,   // one clock
    output logic                        pilot_frame_clean,
    output logic signed [NOISE_R_W-1:0] pilot_frame_re,
    output logic        [NOISE_E_W-1:0] pilot_frame_energy
);

  localparam int OFFSET_W = $clog2(PILOT_SPACING);
  localparam int SLOT_W = $clog2(PILOT_SLOTS) + 1;
  localparam logic [SF_POS_W-1:0] LAST_PILOT = SF_POS_W'(SF_SYMBOLS - PILOT_SPACING);

  // SLOT SELECT
  // Pilots sit on every 64th lane, starting at the lane that brings the position to a multiple
  // of 64. Slot k takes lane offset + 64 k, which below P = 64 exists only in some words.
  logic [OFFSET_W-1:0] offset;

  assign offset = OFFSET_W'(-cpr_pilot_sb.pos[OFFSET_W-1:0]);

  kd_sym_t [PILOT_SLOTS-1:0]      slot_data_s1;
  logic    [PILOT_SLOTS-1:0][1:0] slot_bits_s1;
  logic    [PILOT_SLOTS-1:0]      slot_pilot_s1;

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < PILOT_SLOTS; slot++) begin
      int                       lane;
      logic [     SF_POS_W-1:0] symbol;
      logic [PILOT_INDEX_W-1:0] index;
      lane = slot * PILOT_SPACING + int'(offset);
      symbol = cpr_pilot_sb.pos + SF_POS_W'(lane);
      index = PILOT_INDEX_W'(symbol[SF_POS_W-1:OFFSET_W] - TRAIN_LEN / PILOT_SPACING);
      slot_data_s1[slot] <= cpr_pilot_data[LANE_W'(lane)];
      slot_bits_s1[slot] <= 2'((frame_pilot_pol ? PILOT_Y : PILOT_X) >> (2 * index));
      slot_pilot_s1[slot] <= 1'b0;
      if (cpr_pilot_sb.pos_valid && lane < P && symbol >= SF_POS_W'(TRAIN_LEN)) begin
        slot_pilot_s1[slot] <= 1'b1;
      end
    end
  end

  // CONTROL
  logic has_pilot;
  logic has_first;
  logic has_last;
  logic word_clean;

  always_comb begin
    has_pilot = 1'b0;
    has_first = 1'b0;
    has_last  = 1'b0;
    for (int slot = 0; slot < PILOT_SLOTS; slot++) begin
      int                   lane;
      logic [SF_POS_W-1:0] symbol;
      lane   = slot * PILOT_SPACING + int'(offset);
      symbol = cpr_pilot_sb.pos + SF_POS_W'(lane);
      if (cpr_pilot_sb.pos_valid && lane < P) begin
        has_pilot = has_pilot || symbol >= SF_POS_W'(TRAIN_LEN);
        has_first = has_first || symbol == SF_POS_W'(TRAIN_LEN);
        has_last  = has_last || symbol == LAST_PILOT;
      end
    end
  end

  assign word_clean = cpr_pilot_sb.valid && cpr_pilot_sb.clean && !frame_pilot_hold;

  localparam int CONTROL_STAGES = 3;
  logic [CONTROL_STAGES-1:0] active_pipe;
  logic [CONTROL_STAGES-1:0] first_pipe;
  logic [CONTROL_STAGES-1:0] last_pipe;
  logic [CONTROL_STAGES-1:0] clean_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_pipe <= '0;
      first_pipe  <= '0;
      last_pipe   <= '0;
      clean_pipe  <= '0;
    end else begin
      active_pipe <= {active_pipe[CONTROL_STAGES-2:0], has_pilot};
      first_pipe  <= {first_pipe[CONTROL_STAGES-2:0], has_first};
      last_pipe   <= {last_pipe[CONTROL_STAGES-2:0], has_last};
      clean_pipe  <= {clean_pipe[CONTROL_STAGES-2:0], word_clean};
    end
  end

  // TERMS
  logic signed [PILOT_SLOTS-1:0][ NOISE_TERM_W-1:0] slot_re_s2;
  logic signed [PILOT_SLOTS-1:0][ENERGY_TERM_W-1:0] slot_energy_s2;

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < PILOT_SLOTS; slot++) begin
      if (slot_pilot_s1[slot]) begin
        slot_re_s2[slot]     <= known_term(slot_data_s1[slot], slot_bits_s1[slot], frame_pilot_conj);
        slot_energy_s2[slot] <= symbol_energy(slot_data_s1[slot]);
      end else begin
        slot_re_s2[slot]     <= '0;
        slot_energy_s2[slot] <= '0;
      end
    end
  end

  // WORD SUM
  logic signed [NOISE_TERM_W+SLOT_W-1:0] word_re_s3;
  logic        [            NOISE_E_W-1:0] word_energy_s3;

  always_ff @(posedge clk) begin
    logic signed [NOISE_TERM_W+SLOT_W-1:0] re;
    logic        [            NOISE_E_W-1:0] energy;
    re     = '0;
    energy = '0;
    for (int slot = 0; slot < PILOT_SLOTS; slot++) begin
      re     = re + (NOISE_TERM_W + SLOT_W)'(slot_re_s2[slot]);
      energy = energy + NOISE_E_W'(unsigned'(slot_energy_s2[slot]));
    end
    word_re_s3     <= re;
    word_energy_s3 <= energy;
  end

  // ACCUMULATION
  // The window opens on the word with pilot 0 and closes on the word with pilot 251.
  logic signed [NOISE_R_W-1:0] sum_re;
  logic        [NOISE_E_W-1:0] sum_energy;
  logic                        sum_open;
  logic                        sum_clean;

  always_ff @(posedge clk) begin
    if (active_pipe[CONTROL_STAGES-1]) begin
      sum_re <= (first_pipe[CONTROL_STAGES-1] ? '0 : sum_re) + NOISE_R_W'(word_re_s3);
      sum_energy <= (first_pipe[CONTROL_STAGES-1] ? '0 : sum_energy) + word_energy_s3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_open          <= 1'b0;
      sum_clean         <= 1'b0;
      pilot_frame_done  <= 1'b0;
      pilot_frame_clean <= 1'b0;
    end else begin
      pilot_frame_done <= 1'b0;
      if (active_pipe[CONTROL_STAGES-1]) begin
        if (first_pipe[CONTROL_STAGES-1]) begin
          sum_open  <= 1'b1;
          sum_clean <= clean_pipe[CONTROL_STAGES-1];
        end else begin
          sum_clean <= sum_clean && clean_pipe[CONTROL_STAGES-1];
        end
        if (last_pipe[CONTROL_STAGES-1]) begin
          sum_open          <= 1'b0;
          pilot_frame_done  <= sum_open;
          pilot_frame_clean <= sum_clean && clean_pipe[CONTROL_STAGES-1];
        end
      end
    end
  end

  assign pilot_frame_re     = sum_re;
  assign pilot_frame_energy = sum_energy;

endmodule
