// ============================================================================
// bya_tb_assert.sv : handshake and lockstep port assertions at the top
// ============================================================================

module bya_tb_assert
  import bya_pkg::bya_commit_beat_t;
  import bya_pkg::bya_fetch_req_t;
  import bya_pkg::bya_data_req_t;
  import bya_pkg::bya_core_in_t;
  import bya_pkg::bya_restore_t;
  import bya_tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input bya_commit_beat_t pri_commit_i,
    input bya_fetch_req_t   pri_fetch_req_i,
    input bya_data_req_t    pri_data_req_i,
    input bya_core_in_t     pri_core_in_i,
    input bya_restore_t     pri_restore_i,
    input bya_commit_beat_t chk_commit_i,
    input bya_fetch_req_t   chk_fetch_req_i,
    input bya_data_req_t    chk_data_req_i,
    input bya_core_in_t     chk_core_in_i,
    input bya_restore_t     chk_restore_i,

    input logic        awvalid_i,
    input logic        awready_i,
    input logic [31:0] awaddr_i,
    input logic [ 2:0] awprot_i,
    input logic [ 7:0] awlen_i,
    input logic [ 2:0] awsize_i,
    input logic [ 1:0] awburst_i,
    input logic        wvalid_i,
    input logic        wready_i,
    input logic [31:0] wdata_i,
    input logic [ 3:0] wstrb_i,
    input logic        wlast_i,
    input logic        bvalid_i,
    input logic        bready_i,
    input logic        arvalid_i,
    input logic        arready_i,
    input logic [31:0] araddr_i,
    input logic [ 2:0] arprot_i,
    input logic [ 7:0] arlen_i,
    input logic [ 2:0] arsize_i,
    input logic [ 1:0] arburst_i,
    input logic        rvalid_i,
    input logic        rready_i,

    input logic        psel_i,
    input logic        penable_i,
    input logic        pwrite_i,
    input logic [11:0] paddr_i,
    input logic [31:0] pwdata_i,
    input logic        pready_i,
    input logic        pslverr_i,
    input logic [31:0] prdata_i,

    input logic safe_state_i
);

  int error_count;

  function automatic void fail(string text);
    $display("ERROR: assertion: %s at %0t", text, $time);
    error_count++;
  endfunction

  // ==========================================================================
  // AXI write channels
  // ==========================================================================
  a_aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    awvalid_i && !awready_i |=> awvalid_i && $stable(
      awaddr_i
  ) && $stable(
      awprot_i
  ) && $stable(
      awlen_i
  ) && $stable(
      awsize_i
  ) && $stable(
      awburst_i
  ))
  else fail("AW valid dropped or payload changed before ready");

  a_w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wvalid_i && !wready_i |=> wvalid_i && $stable(
      wdata_i
  ) && $stable(
      wstrb_i
  ) && $stable(
      wlast_i
  ))
  else fail("W valid dropped or payload changed before ready");

  a_aw_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    awvalid_i |-> awlen_i == 8'd0 && awburst_i == 2'b01 && awsize_i == 3'd2 && awprot_i == 3'd0)
  else fail("AW is not a single word beat with data protection");

  a_w_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wvalid_i |-> wlast_i)
  else fail("W beat without last");

  a_aw_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      awvalid_i
  ) && !$isunknown(
      wvalid_i
  ) && !$isunknown(
      bready_i
  ))
  else fail("unknown write channel control");

  // ==========================================================================
  // AXI read channels
  // ==========================================================================
  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arvalid_i && !arready_i |=> arvalid_i && $stable(
      araddr_i
  ) && $stable(
      arprot_i
  ) && $stable(
      arlen_i
  ) && $stable(
      arsize_i
  ) && $stable(
      arburst_i
  ))
  else fail("AR valid dropped or payload changed before ready");

  a_ar_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arvalid_i |-> arlen_i == 8'd0 && arburst_i == 2'b01 && arsize_i <= 3'd2 &&
    arprot_i[1:0] == 2'b00)
  else fail("AR is not a single beat");

  a_ar_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      arvalid_i
  ) && !$isunknown(
      rready_i
  ))
  else fail("unknown read channel control");

  // ==========================================================================
  // Reset
  // ==========================================================================
  a_reset_quiet :
  assert property (@(posedge clk_i)
    !rst_ni |-> !awvalid_i && !wvalid_i && !arvalid_i && !bready_i && !rready_i && !pready_i &&
    !safe_state_i)
  else fail("an AXI or APB port is active while the block is in reset");

  a_reset_bundles :
  assert property (@(posedge clk_i)
    !rst_ni |-> !pri_core_in_i.fetch_ready && !pri_core_in_i.fetch_rsp_valid &&
    !pri_core_in_i.data_ready && !pri_core_in_i.data_rsp_valid && !chk_core_in_i.fetch_ready &&
    !chk_core_in_i.fetch_rsp_valid && !chk_core_in_i.data_ready && !chk_core_in_i.data_rsp_valid)
  else fail("a core input bundle offers a transfer while the block is in reset");

  // The first edge after reset is exempt, because a ready flop rises at that edge. A reset
  // pulse between two edges leaves no low sample of rst_ni, so the edge is counted by a flop.
  logic edge_after_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_after_reset_q <= 1'b0;
    end else begin
      edge_after_reset_q <= 1'b1;
    end
  end

  a_apb_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) edge_after_reset_q |-> pready_i)
  else fail("APB ready low out of reset");

  // ==========================================================================
  // APB target
  // ==========================================================================
  a_apb_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && penable_i |-> !$isunknown(
      pready_i
  ) && !$isunknown(
      pslverr_i
  ))
  else fail("unknown APB response");

  a_apb_read_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    psel_i && penable_i && pready_i && !pwrite_i && !pslverr_i |-> !$isunknown(
      prdata_i
  ))
  else fail("unknown APB read data");

  a_apb_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    psel_i && !penable_i |=> psel_i && penable_i && $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ) && $stable(
      pwdata_i
  ))
  else fail("APB access phase does not follow setup");

  // ==========================================================================
  // Lockstep port
  // ==========================================================================
  a_pri_halt :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pri_core_in_i.halt |-> !pri_commit_i.valid && !pri_fetch_req_i.valid && !pri_data_req_i.valid)
  else fail("primary commits or requests while halted");

  a_chk_halt :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chk_core_in_i.halt |-> !chk_commit_i.valid && !chk_fetch_req_i.valid && !chk_data_req_i.valid)
  else fail("checker commits or requests while halted");

  a_restore_both :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pri_restore_i.active == chk_restore_i.active && pri_restore_i.write == chk_restore_i.write &&
    (!pri_restore_i.write || (pri_restore_i.index == chk_restore_i.index &&
                              pri_restore_i.value == chk_restore_i.value)))
  else fail("restore ports differ");

  a_restore_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pri_restore_i.write |-> pri_restore_i.active && pri_restore_i.index < IMAGE_WORDS)
  else fail("restore write outside the image or outside restore");

  a_pri_fetch_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pri_fetch_req_i.valid && !pri_core_in_i.fetch_ready |=>
    pri_core_in_i.halt || pri_restore_i.active ||
    (pri_fetch_req_i.valid && $stable(
      pri_fetch_req_i.addr
  )))
  else fail("primary fetch request dropped before ready");

  a_pri_data_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pri_data_req_i.valid && !pri_core_in_i.data_ready |=>
    pri_core_in_i.halt || pri_restore_i.active ||
    (pri_data_req_i.valid && $stable(
      pri_data_req_i
  )))
  else fail("primary data request dropped before ready");

  // ==========================================================================
  // Safe state
  // ==========================================================================
  a_safe_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) safe_state_i |=> safe_state_i)
  else fail("safe state dropped before reset");

  a_safe_no_new_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) safe_state_i && !awvalid_i |=> !awvalid_i)
  else fail("a write started in safe state");

  a_safe_no_new_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) safe_state_i && !arvalid_i |=> !arvalid_i)
  else fail("a read started in safe state");

  a_safe_pri_halt :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    safe_state_i ##1 safe_state_i |-> !pri_commit_i.valid)
  else fail("primary commits in safe state");

endmodule
