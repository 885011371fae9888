// ============================================================================
// jf_gls_bind.sv : monitor and checker binds on the netlist
// ============================================================================

// Synthesis keeps the hierarchy but names each module after its instance, so
// these binds take the netlist names. The binds in dv/sva name the RTL modules
// and find nothing in a netlist. Only checkers that read ports alone are bound.

// ============================================================================
// Tree operation monitor
// ============================================================================

// The refill path of a pop is internal to the tree, so it is tied to none and
// the monitor reports every pop as refilled in the flip-flop levels. Only the
// same-path figures read it.
bind \jf_tree$jf_pifo_top.u_tree jf_tree_mon u_tree_mon (
    .clk            (clk),
    .rst_n          (rst_n),
    .tree_op_valid  (tree_op_valid),
    .tree_op_ready  (tree_op_ready),
    .tree_op_kind   (tree_op_kind),
    .tree_op_entry  (tree_op_entry),
    .tree_op_clamp  (tree_op_clamp),
    .tree_pop_entry (tree_pop_entry),
    .tree_issue_kind('0),
    .tree_issue_node('0)
);

// ============================================================================
// Per-queue commit monitor
// ============================================================================

bind \jf_qm$jf_pifo_top.u_qm jf_qm_mon u_qm_mon (
    .clk                 (clk),
    .rst_n               (rst_n),
    .qm_qop_commit       (qm_qop_commit),
    .qm_qop_commit_queue (qm_qop_commit_queue),
    .qm_qop_commit_field (qm_qop_commit_field),
    .qm_qop_commit_write (qm_qop_commit_write),
    .qm_qop_commit_wdata (qm_qop_commit_wdata),
    .qm_qop_commit_status(qm_qop_commit_status)
);

// ============================================================================
// Register port checker
// ============================================================================

// The queue width comes from the port, because the netlist keeps no
// localparam to name
bind \jf_regs$jf_pifo_top.u_regs jf_regs_chk #(
    .QUEUE_AW($bits(regs_qop_queue))
) u_regs_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_axil_awvalid     (s_axil_awvalid),
    .s_axil_awready     (s_axil_awready),
    .s_axil_awaddr      (s_axil_awaddr),
    .s_axil_awprot      (s_axil_awprot),
    .s_axil_wvalid      (s_axil_wvalid),
    .s_axil_wready      (s_axil_wready),
    .s_axil_wdata       (s_axil_wdata),
    .s_axil_wstrb       (s_axil_wstrb),
    .s_axil_bvalid      (s_axil_bvalid),
    .s_axil_bready      (s_axil_bready),
    .s_axil_bresp       (s_axil_bresp),
    .s_axil_arvalid     (s_axil_arvalid),
    .s_axil_arready     (s_axil_arready),
    .s_axil_araddr      (s_axil_araddr),
    .s_axil_arprot      (s_axil_arprot),
    .s_axil_rvalid      (s_axil_rvalid),
    .s_axil_rready      (s_axil_rready),
    .s_axil_rdata       (s_axil_rdata),
    .s_axil_rresp       (s_axil_rresp),
    .regs_init_done     (regs_init_done),
    .regs_policy        (regs_policy),
    .regs_sp_mode       (regs_sp_mode),
    .regs_credit_load   (regs_credit_load),
    .regs_qop_valid     (regs_qop_valid),
    .regs_qop_write     (regs_qop_write),
    .regs_qop_field     (regs_qop_field),
    .regs_qop_queue     (regs_qop_queue),
    .regs_qop_wdata     (regs_qop_wdata),
    .qm_qop_ready       (qm_qop_ready),
    .qm_qop_commit      (qm_qop_commit),
    .qm_qop_commit_field(qm_qop_commit_field),
    .qm_drop_valid      (qm_drop_valid),
    .qm_drop_amount     (qm_drop_amount),
    .qm_status_valid    (qm_status_valid),
    .qm_status_code     (qm_status_code)
);
