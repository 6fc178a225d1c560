module kd_top_props_checker
  import kd_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           rst_sync_n,
    input logic           adc_valid,
    input logic           adc_tag,
    input logic           m_axis_tvalid,
    input logic [2*P+1:0] m_axis_tuser
);

  localparam int TAG_BIT = 2 * P + 1;

  default clocking @(posedge clk);
  endclocking

  // Nothing is checked before the first reset, because the history holds no ADC word yet.
  logic seen_reset = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) seen_reset <= 1'b1;
  end

  default disable iff (!rst_n || !seen_reset);

  // CLOCKS SINCE RELEASE
  // An ADC word counts from the first clock the block's own synchronizer lets go.
  int unsigned released;
  logic [LATENCY-1:0] tag_history;  // bit i: adc_tag i + 1 clocks before
  logic [LATENCY-1:0] valid_history;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      released <= 0;
    end else if (released < LATENCY) begin
      released <= released + 1;
    end
  end

  always_ff @(posedge clk) begin
    tag_history   <= {tag_history[LATENCY-2:0], adc_tag};
    valid_history <= {valid_history[LATENCY-2:0], adc_valid};
  end

  // TAG AND VALID LATENCY
  a_tag_exact :
  assert property (m_axis_tuser[TAG_BIT] == (released >= LATENCY && tag_history[LATENCY-1]))
  else $error("tag out differs from adc_tag %0d clocks earlier", LATENCY);

  a_valid_exact :
  assert property (m_axis_tvalid == (released >= LATENCY && valid_history[LATENCY-1]))
  else $error("TVALID differs from adc_valid %0d clocks earlier", LATENCY);

  a_tag_out :
  assert property (disable iff (!rst_sync_n || !seen_reset) adc_tag |-> ##LATENCY m_axis_tuser[TAG_BIT])
  else $error("tag did not leave after %0d clocks", LATENCY);

  c_tag_out :
  cover property (m_axis_tuser[TAG_BIT]);

endmodule

bind kd_top kd_top_props_checker u_kd_top_props_checker (.*);
