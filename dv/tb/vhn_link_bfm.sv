module vhn_link_bfm (
    input  logic                                    clk,
    input  int                                      port,
    input  logic                                    home_ready,
    output logic                                    req_in_valid,
    output logic [       vhn_tb_pkg::REQ_W-1:0]     req_in_flit,
    input  logic                                    req_in_credit,
    output logic                                    rsp_in_valid,
    output logic [   vhn_tb_pkg::RSP_HDR_W-1:0]     rsp_in_hdr,
    output logic [   vhn_tb_pkg::LINE_BITS-1:0]     rsp_in_data,
    output logic [  vhn_tb_pkg::LINE_BYTES-1:0]     rsp_in_mask,
    input  logic                                    rsp_in_credit,
    input  logic                                    prb_out_valid,
    input  logic [       vhn_tb_pkg::PRB_W-1:0]     prb_out_flit,
    output logic                                    prb_out_credit,
    input  logic                                    rsp_out_valid,
    input  logic [   vhn_tb_pkg::RSP_HDR_W-1:0]     rsp_out_hdr,
    input  logic [   vhn_tb_pkg::LINE_BITS-1:0]     rsp_out_data,
    output logic                                    rsp_out_credit,
    output logic                                    link_up
);

  import vhn_tb_pkg::*;
  import vhn_ref_pkg::*;

  // credits held toward the home, and credits the home holds toward us
  int req_credits;
  int rsp_credits;
  int prb_home_credits;
  int rsp_home_credits;
  bit was_ready;
  bit down;

  initial begin
    req_in_valid = 0;
    req_in_flit = '0;
    rsp_in_valid = 0;
    rsp_in_hdr = '0;
    rsp_in_data = '0;
    rsp_in_mask = '0;
    prb_out_credit = 0;
    rsp_out_credit = 0;
    link_up = 1;
    req_credits = 0;
    rsp_credits = 0;
    prb_home_credits = 0;
    rsp_home_credits = 0;
    was_ready = 0;
    down = 0;
  end

  function automatic void note_wr_data(logic [RSP_HDR_W-1:0] hdr);
    rsp_msg_t m;
    m = unpack_rsp(hdr);
    if (m.opc == RSP_WR_DATA && pull_map[port].exists(int'(m.htag)))
      wr_data_sent[port][pull_map[port][int'(m.htag)]] = cycle;
  endfunction

  function automatic bit throttle_ok();
    return int'($urandom % 100) < link_cfg[port].credit_pct;
  endfunction

  always @(posedge clk) begin
    bit sent_req;
    bit sent_rsp;
    flit_t f;

    req_in_valid <= 1'b0;
    rsp_in_valid <= 1'b0;
    prb_out_credit <= 1'b0;
    rsp_out_credit <= 1'b0;
    link_up <= !link_down[port];

    // restart: a home that left ready forgets every credit and message; before the first edge in
    // reset the home's outputs are only the start values of its flops
    if (!home_ready || !reset_seen) begin
      if (was_ready) port_restart(port);
      was_ready = 0;
      req_credits = 0;
      rsp_credits = 0;
      prb_home_credits = 0;
      rsp_home_credits = 0;
      if (reset_seen && (prb_out_valid || rsp_out_valid)) tb_error($sformatf("port %0d: home sent a flit while not ready", port));
    end else begin
      was_ready = 1;

      // credits returned by the home
      if (req_in_credit) req_credits++;
      if (rsp_in_credit) rsp_credits++;
      if (req_credits > REQ_BUF_DEPTH)
        tb_error($sformatf("port %0d: home returned %0d request credits, buffer holds %0d", port,
                           req_credits, REQ_BUF_DEPTH));
      if (rsp_credits > RSP_BUF_DEPTH)
        tb_error($sformatf("port %0d: home returned %0d response credits, buffer holds %0d", port,
                           rsp_credits, RSP_BUF_DEPTH));

      // flits from the home
      if (prb_out_valid) begin
        if (prb_home_credits == 0) tb_error($sformatf("port %0d: probe sent without a credit", port));
        else prb_home_credits--;
        if (!link_down[port] && !link_discard[port]) home_prb_out(port, prb_out_flit);
        f = '{default: '0};
        f.prb = prb_out_flit;
        f.due = cycle + urange(link_cfg[port].lat_min, link_cfg[port].lat_max);
        f.epoch = port_epoch[port];
        // a link that is down still returns credits, and drops what the home sends
        if (!link_down[port] && !link_discard[port]) prb_rxq[port].push_back(f);
      end
      if (rsp_out_valid) begin
        if (rsp_home_credits == 0) tb_error($sformatf("port %0d: response sent without a credit", port));
        else rsp_home_credits--;
        if (!link_down[port] && !link_discard[port]) home_rsp_out(port, rsp_out_hdr, rsp_out_data);
        f = '{default: '0};
        f.hdr = rsp_out_hdr;
        f.data = rsp_out_data;
        f.due = cycle + urange(link_cfg[port].lat_min, link_cfg[port].lat_max);
        f.epoch = port_epoch[port];
        if (!link_down[port] && !link_discard[port]) rsp_rxq[port].push_back(f);
      end

      // requests toward the home
      sent_req = 0;
      if (!tx_stop && !link_down[port] && !link_cfg[port].req_hold && req_credits > 0 && req_txq[port].size() > 0 && throttle_ok())
        if (req_txq[port][0].due <= cycle) begin
          f = req_txq[port].pop_front();
          req_in_valid <= 1'b1;
          req_in_flit <= f.req;
          req_credits--;
          home_req_in(port, f.req);
          sent_req = 1;
        end

      // injected responses go first and ignore rsp_hold
      sent_rsp = 0;
      if (!tx_stop && !link_down[port] && rsp_credits > 0 && rsp_inject_q[port].size() > 0)
        if (rsp_inject_q[port][0].due <= cycle) begin
          f = rsp_inject_q[port].pop_front();
          rsp_in_valid <= 1'b1;
          rsp_in_hdr <= f.hdr;
          rsp_in_data <= f.data;
          rsp_in_mask <= f.mask;
          rsp_credits--;
          stat_rsp_injected++;
          sent_rsp = 1;
        end

      // responses toward the home
      if (!sent_rsp && !tx_stop && !link_down[port] && !link_cfg[port].rsp_hold && rsp_credits > 0 && rsp_txq[port].size() > 0 && throttle_ok())
        if (rsp_txq[port][0].due <= cycle) begin
          f = rsp_txq[port].pop_front();
          rsp_in_valid <= 1'b1;
          rsp_in_hdr <= f.hdr;
          rsp_in_data <= f.data;
          rsp_in_mask <= f.mask;
          rsp_credits--;
          note_wr_data(f.hdr);
          home_rsp_in(port, f.hdr, f.data, f.mask);
          sent_rsp = 1;
        end

      // credits toward the home for our own buffers
      if (prb_home_credits + prb_rxq[port].size() < link_cfg[port].prb_depth && throttle_ok()) begin
        prb_out_credit <= 1'b1;
        prb_home_credits++;
      end
      if (rsp_home_credits + rsp_rxq[port].size() < link_cfg[port].rsp_depth && throttle_ok()) begin
        rsp_out_credit <= 1'b1;
        rsp_home_credits++;
      end
    end
  end

endmodule
