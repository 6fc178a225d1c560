module kd_ctrl_commit_props
  import kd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    input logic           psel,
    input logic           penable,
    input logic           pwrite,
    input logic    [15:0] paddr,
    input logic           pready,
    input logic    [31:0] prdata,
    input logic           pslverr,
    input kd_cfg_t        ctrl_all_cfg,
    input logic           ctrl_ingest_commit,
    input logic           demap_ctrl_commit_done,

    // Internal state
    input kd_regs_pkg::kd_cmd_t regs_cmd,
    input kd_cfg_t              regs_staging,
    input logic                 commit_pending,
    input logic                 staging_locked
);

  // HELPER REGISTERS
  logic    checking_q;  // one clock out of reset, so the previous values mean something
  logic    in_flight_q;
  logic    locked_q;
  logic    marker_q;
  logic    wait_q;  // previous clock was an access phase without PREADY
  logic    setup_q;
  logic    selected_q;
  logic    write_q;
  logic [15:0] addr_q;
  kd_cfg_t cfg_q;
  kd_cfg_t staging_q;
  kd_cfg_t commanded_q;  // staging as it was at the last COMMIT

  logic    access;
  logic    window;

  assign access = psel && penable;
  assign window = paddr >= 16'h8000 || paddr[15:8] == 8'h10;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q  <= 1'b0;
      in_flight_q <= 1'b0;
      locked_q    <= 1'b0;
      marker_q    <= 1'b0;
      wait_q      <= 1'b0;
      setup_q     <= 1'b0;
      selected_q  <= 1'b0;
    end else begin
      checking_q  <= 1'b1;
      in_flight_q <= ctrl_ingest_commit || (in_flight_q && !demap_ctrl_commit_done);
      locked_q    <= staging_locked;
      marker_q    <= ctrl_ingest_commit;
      wait_q      <= access && !pready;
      setup_q     <= psel && !penable;
      selected_q  <= psel;
    end
  end

  // Not reset, because a setup phase may fall in the last reset clock and an access phase may
  // be held across a reset.
  logic        select_q;
  logic [15:0] select_addr_q;
  logic        select_write_q;

  always_ff @(posedge clk) begin
    select_q       <= psel;
    select_addr_q  <= paddr;
    select_write_q <= pwrite;
  end

  always_ff @(posedge clk) begin
    addr_q    <= paddr;
    write_q   <= pwrite;
    cfg_q     <= ctrl_all_cfg;
    staging_q <= regs_staging;
    if (regs_cmd.commit) begin
      commanded_q <= regs_staging;
    end
  end

  // ENVIRONMENT
  // The proof starts in reset, so every design register begins at its reset value.
  logic first_q;

  initial first_q = 1'b1;

  always @(posedge clk) begin
    first_q <= 1'b0;
  end

  reset_first :
  assume property (@(posedge clk) !first_q || !rst_n);

  // The marker leaves the last unit only after it was launched, and the master keeps the
  // APB4 phase order with a stable address. A setup phase or a wait state in reset need not be
  // followed by its access phase.
  done_after_launch :
  assume property (@(posedge clk) !rst_n || !demap_ctrl_commit_done || in_flight_q);

  enable_with_select :
  assume property (@(posedge clk) !penable || psel);

  access_follows_setup :
  assume property (@(posedge clk)
    !rst_n || !(setup_q || wait_q) || (access && paddr == addr_q && pwrite == write_q));

  setup_before_access :
  assume property (@(posedge clk)
    !access || (select_q && paddr == select_addr_q && pwrite == select_write_q));

  // COMMIT ATOMICITY
  cfg_changes_at_launch :
  assert property (@(posedge clk)
    !checking_q || !rst_n || ctrl_ingest_commit || ctrl_all_cfg == cfg_q);

  cfg_frozen_in_flight :
  assert property (@(posedge clk) !checking_q || !rst_n || !in_flight_q || ctrl_all_cfg == cfg_q);

  cfg_launch_copies_staging :
  assert property (@(posedge clk)
    !checking_q || !rst_n || !ctrl_ingest_commit || ctrl_all_cfg == staging_q);

  cfg_launch_copies_command :
  assert property (@(posedge clk)
    !checking_q || !rst_n || !ctrl_ingest_commit || ctrl_all_cfg == commanded_q);

  staging_frozen_while_locked :
  assert property (@(posedge clk) !checking_q || !rst_n || !locked_q || regs_staging == staging_q);

  single_launch :
  assert property (@(posedge clk) !rst_n || !ctrl_ingest_commit || !in_flight_q);

  marker_one_clock :
  assert property (@(posedge clk) !rst_n || !marker_q || !ctrl_ingest_commit);

  launch_while_pending :
  assert property (@(posedge clk) !rst_n || !ctrl_ingest_commit || commit_pending);

  pending_in_flight :
  assert property (@(posedge clk) !rst_n || !in_flight_q || commit_pending);

  lock_while_pending :
  assert property (@(posedge clk) !rst_n || !staging_locked || commit_pending);

  // APB
  no_ready_in_reset :
  assert property (@(posedge clk) rst_n || !pready);

  ready_only_in_access :
  assert property (@(posedge clk) !pready || access);

  error_only_with_ready :
  assert property (@(posedge clk) !pslverr || (access && pready));

  rdata_only_on_read :
  assert property (@(posedge clk) prdata == '0 || (access && pready && !pwrite && !pslverr));

  register_zero_wait :
  assert property (@(posedge clk)
    !rst_n || !access || (!pwrite && window) || !selected_q || pready);

  wait_after_reset :
  assert property (@(posedge clk) !access || selected_q || !pready);

  window_one_wait :
  assert property (@(posedge clk) !rst_n || !checking_q || !wait_q || !access || pready);

endmodule
