// Shadow and in-use equalizer tap sets behind the register port.
module kd_adapt_tap_store
  import kd_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   ctrl_adapt_tap_write,
    input  logic    [     5:0]                     ctrl_adapt_tap_addr,
    input  kd_tap_t                                ctrl_adapt_tap_wdata,
    input  logic                                   ctrl_adapt_tap_load,
    output kd_tap_t                                adapt_ctrl_tap_rdata,
    output kd_tap_t [NPOL-1:0][NPOL-1:0][NTAP-1:0] adapt_mimo_taps,
    output logic                                   adapt_mimo_taps_load
);

  localparam int TAP_COUNT = NPOL * NPOL * NTAP;  // 60, address (out_pol*2 + in_pol)*15 + tap
  localparam int CENTRE = NTAP / 2;
  localparam int TAP_ONE = 1 << (TAP_W - 2);  // 1.0 in Q1.10

  kd_tap_t shadow_q[TAP_COUNT];
  kd_tap_t active_q[TAP_COUNT];
  logic    addr_in_range;

  assign addr_in_range = ctrl_adapt_tap_addr < 6'(TAP_COUNT);

  // Reset value of both sets is a centre spike of 1.0 on XX and YY.
  function automatic kd_tap_t spike_tap(int index);
    kd_tap_t tap;
    tap = '0;
    if (index == CENTRE || index == (NPOL + 1) * NTAP + CENTRE) begin
      tap.re = TAP_W'(TAP_ONE);
    end
    return tap;
  endfunction

  // SHADOW AND IN-USE SETS
  // A load copies the shadow as it stood before this cycle, so a write in the load cycle
  // stays in the shadow for the next load.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < TAP_COUNT; index++) begin
        shadow_q[index] <= spike_tap(index);
        active_q[index] <= spike_tap(index);
      end
      adapt_mimo_taps_load <= 1'b0;
    end else begin
      if (ctrl_adapt_tap_write && addr_in_range) begin
        shadow_q[ctrl_adapt_tap_addr] <= ctrl_adapt_tap_wdata;
      end
      if (ctrl_adapt_tap_load) begin
        active_q <= shadow_q;
      end
      adapt_mimo_taps_load <= ctrl_adapt_tap_load;
    end
  end

  // READ BACK
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adapt_ctrl_tap_rdata <= '0;
    end else begin
      adapt_ctrl_tap_rdata <= addr_in_range ? active_q[ctrl_adapt_tap_addr] : '0;
    end
  end

  // TO THE EQUALIZER
  always_comb begin
    for (int out_pol = 0; out_pol < NPOL; out_pol++) begin
      for (int in_pol = 0; in_pol < NPOL; in_pol++) begin
        for (int tap = 0; tap < NTAP; tap++) begin
          adapt_mimo_taps[out_pol][in_pol][tap] = active_q[(out_pol*NPOL+in_pol)*NTAP+tap];
        end
      end
    end
  end

endmodule
