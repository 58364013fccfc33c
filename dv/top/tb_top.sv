module tb_top;
  import hnv_pkg::*;
  import hnv_tb_pkg::*;
  import hnv_ref_pkg::*;
  import hnv_tb_env_pkg::*;

  // CLOCK AND RESET

  bit clk;

  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // PORTS

  hnv_tb_if u_if (.clk(clk));

  hnv_host_req_t   host_req;
  hnv_host_rsp_t   host_rsp;
  hnv_buf_req_t    buf_req;
  hnv_buf_rsp_t    buf_rsp;
  logic            msix_valid;
  logic [VecW-1:0] msix_vector;
  logic            msix_ready;
  hnv_be_req_t     be_req;
  hnv_be_rsp_t     be_rsp;

  hnv_top u_dut (
      .clk_i        (clk),
      .rst_ni       (u_if.rst_n),
      .reg_req_i    (u_if.reg_req),
      .reg_rsp_o    (u_if.reg_rsp),
      .host_req_o   (host_req),
      .host_rsp_i   (host_rsp),
      .buf_req_o    (buf_req),
      .buf_rsp_i    (buf_rsp),
      .msix_valid_o (msix_valid),
      .msix_vector_o(msix_vector),
      .msix_ready_i (msix_ready),
      .be_req_o     (be_req),
      .be_rsp_i     (be_rsp),
      .fw_irq_o     (u_if.fw_irq)
  );

  // MODELS

  hnv_host_mem u_host_mem (
      .clk_i (clk),
      .rst_ni(u_if.rst_n),
      .req_i (host_req),
      .rsp_o (host_rsp)
  );

  hnv_buf_mem u_buf_mem (
      .clk_i (clk),
      .rst_ni(u_if.rst_n),
      .req_i (buf_req),
      .rsp_o (buf_rsp)
  );

  hnv_backend_model u_backend (
      .clk_i (clk),
      .rst_ni(u_if.rst_n),
      .req_i (be_req),
      .rsp_o (be_rsp)
  );

  hnv_msix_sink u_msix (
      .clk_i   (clk),
      .rst_ni  (u_if.rst_n),
      .valid_i (msix_valid),
      .vector_i(msix_vector),
      .ready_o (msix_ready)
  );

  hnv_tb_checks u_checks (
      .clk_i        (clk),
      .rst_ni       (u_if.rst_n),
      .reg_req_i    (u_if.reg_req),
      .reg_rsp_i    (u_if.reg_rsp),
      .host_req_i   (host_req),
      .host_rsp_i   (host_rsp),
      .buf_req_i    (buf_req),
      .buf_rsp_i    (buf_rsp),
      .msix_valid_i (msix_valid),
      .msix_vector_i(msix_vector),
      .msix_ready_i (msix_ready),
      .be_req_i     (be_req),
      .be_rsp_i     (be_rsp)
  );

  hnv_tb_cover u_cover (
      .clk_i     (clk),
      .rst_ni    (u_if.rst_n),
      .host_req_i(host_req),
      .host_rsp_i(host_rsp)
  );

  // WATCHDOG

  initial begin
    longint unsigned limit;
    if (!$value$plusargs("MAX_CYCLES=%d", limit)) limit = 20_000_000;
    forever begin
      @(posedge clk);
      if (cycle > limit) begin
        tb_error($sformatf("cycle limit %0d reached", limit));
        $display("TEST FAILED (watchdog)");
        $finish;
      end
    end
  end

  initial begin
    hnv_env env;
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "qd1_read";
    env = new();
    env.vif = u_if;
    env.run(name);
    $finish;
  end

endmodule
