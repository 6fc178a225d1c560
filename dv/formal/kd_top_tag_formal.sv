module kd_top_tag_formal
  import kd_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            adc_valid,
    input logic            adc_tag,
    input kd_adc_t [S-1:0] adc_xi,
    input kd_adc_t [S-1:0] adc_xq,
    input kd_adc_t [S-1:0] adc_yi,
    input kd_adc_t [S-1:0] adc_yq,
    input logic            psel,
    input logic            penable,
    input logic            pwrite,
    input logic    [ 15:0] paddr,
    input logic    [ 31:0] pwdata,
    input logic    [  3:0] pstrb,
    input logic    [  2:0] pprot
);

  localparam int TAG_BIT = 2 * P + 1;

  // DESIGN
  // Only the stream flags leave the wrapper, so flattening drops the data path.
  logic signed [CLKCTL_W-1:0] clkctl_word;
  logic m_axis_tvalid;
  logic [NPOL*P*LLR_PER_SYM*LLR_W-1:0] m_axis_tdata;
  logic [2*P+1:0] m_axis_tuser;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;

  kd_top u_top (
      .clk          (clk),
      .rst_n        (rst_n),
      .adc_valid    (adc_valid),
      .adc_tag      (adc_tag),
      .adc_xi       (adc_xi),
      .adc_xq       (adc_xq),
      .adc_yi       (adc_yi),
      .adc_yq       (adc_yq),
      .clkctl_word  (clkctl_word),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  // REFERENCE DELAY LINE
  // A second kd_reset_sync gives the reference the same release clock as the block, which
  // ignores the ADC word until its own synchronizer lets go.
  logic rst_sync_n;
  logic [LATENCY-1:0] tag_q;
  logic [LATENCY-1:0] valid_q;

  kd_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(rst_sync_n)
  );

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      tag_q   <= '0;
      valid_q <= '0;
    end else begin
      tag_q   <= {tag_q[LATENCY-2:0], adc_tag};
      valid_q <= {valid_q[LATENCY-2:0], adc_valid};
    end
  end

  // ENVIRONMENT
  // Reset is free after the first clock, so mid-traffic resets are covered too.
  logic first_q;

  initial first_q = 1'b1;

  always @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

  // TAG AND VALID LATENCY
  always_comb begin
    if (!first_q) begin
      tag_exact : assert (m_axis_tuser[TAG_BIT] == tag_q[LATENCY-1]);
      valid_exact : assert (m_axis_tvalid == valid_q[LATENCY-1]);
    end
  end

endmodule
