module vhn_global_chk #(
    parameter integer PF_SETS = 8192
) (
    input logic clk
);

  import vhn_tb_pkg::*;
  import vhn_ref_pkg::*;

  // sweep period in cycles, 0 for event checks only
  int sweep_period = 1;
  // bound on any request's life, in cycles
  int age_limit = 20000;
  longint sweeps = 0;
  longint inclusion_sweeps = 0;
  longint inclusion_checked = 0;
  longint inclusion_checked_port[NUM_PORTS];

  // a socket that was removed while its link stayed up holds no line of this home
  bit removed_reported[NUM_PORTS][longint];

  function automatic void removed_holders();
    longint lines[$];
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!port_active[p] || socket_enabled[p] || socket_leaving[p] || link_down[p] || link_discard[p]) continue;
      cache_keys(p, lines);
      foreach (lines[k])
        if (!removed_reported[p].exists(lines[k])) begin
          tb_error($sformatf("port %0d holds line %h in %s while its socket is removed", p, lines[k],
                             cst_name(caches[p][lines[k]].state)));
          removed_reported[p][lines[k]] = 1;
        end
    end
  endfunction

  // every cached line: single writer or readers, and the line's value
  function automatic void sweep();
    bit seen[longint];
    longint lines[$];
    removed_holders();
    for (int p = 0; p < NUM_PORTS; p++) begin
      cache_keys(p, lines);
      foreach (lines[k])
        if (!seen.exists(lines[k])) begin
          seen[lines[k]] = 1;
          check_line(lineaddr_t'(lines[k]), "sweep");
        end
    end
    sweeps++;
  endfunction

  // every request answered within the bound
  function automatic void ages();
    int keys[$];
    for (int p = 0; p < NUM_PORTS; p++) begin
      outst_keys(p, keys);
      foreach (keys[k])
        if (cycle - outst[p][keys[k]].issued > age_limit) begin
          tb_error($sformatf("port %0d: %s rtag %0d line %h outstanding for %0d cycles", p,
                             req_name(outst[p][keys[k]].req.opc), keys[k], outst[p][keys[k]].line,
                             cycle - outst[p][keys[k]].issued));
          outst[p][keys[k]].issued = cycle;
        end
    end
  endfunction

  // probe-filter contents, decoded from the words written to each entry RAM
  localparam integer SET_W = $clog2(PF_SETS);
  localparam integer ROW_W = SET_W - PF_BANK_W;
  localparam integer TAG_W = LOCAL_LINE_W - SET_W;
  localparam integer ENTRY_W = PFE_TAG_LSB + TAG_W;

  logic [ENTRY_W-1:0] pf_words[PF_BANKS][PF_WAYS][int];
  longint pf_written_at[PF_BANKS][PF_WAYS][int];

  function automatic void pf_write(int bank, int way, int row, logic [ENTRY_W-1:0] entry, logic cerr,
                                   logic uerr);
    if (cerr !== 1'b0 || uerr !== 1'b0)
      tb_error($sformatf("probe filter bank %0d way %0d row %0d written with a word that fails its check bits",
                         bank, way, row));
    pf_words[bank][way][row] = entry;
    pf_written_at[bank][way][row] = cycle;
  endfunction

  // A reset or an accepted warm-up clears the filter. A word last written before that is ignored, so
  // that an entry left from an earlier directed period never stands in for a missing one, however the
  // clear is carried out.
  longint pf_cleared_at = 0;
  longint warmup_written_at = -1;
  longint pf_clears = 0;

  always @(posedge clk) begin
    if (tb.rst_n !== 1'b1) begin
      pf_cleared_at = cycle;
      warmup_written_at = -1;
    end else begin
      if (warmup_written_at >= 0 && tb.reconfig_busy === 1'b1) begin
        pf_cleared_at = warmup_written_at;
        pf_clears++;
        warmup_written_at = -1;
        warmup_running = 1;
      end else if (warmup_written_at >= 0 && cycle - warmup_written_at > 4) warmup_written_at = -1;
      if (tb.psel && tb.penable && !tb.pready && tb.pwrite && tb.paddr == REG_CMD &&
          tb.pwdata[CMD_OP_W-1:0] == CMD_DIRECTED &&
          tb.reconfig_busy === 1'b0)
        warmup_written_at = cycle;
    end
  end

  // the filter's RAM ports and update report are read inside the RTL, so a netlist run has no
  // inclusion check
`ifndef VHN_NETLIST
  genvar gb;
  genvar gw;
  for (gb = 0; gb < PF_BANKS; gb++) begin : g_bank
    for (gw = 0; gw < PF_WAYS; gw++) begin : g_way
      wire ram_ce = tb.dut.u_pf.g_bank[gb].g_way[gw].u_ram.ce;
      wire ram_we = tb.dut.u_pf.g_bank[gb].g_way[gw].u_ram.we;
      wire [ROW_W-1:0] ram_addr = tb.dut.u_pf.g_bank[gb].g_way[gw].u_ram.addr;
      wire [ENTRY_W+PFE_ECC_W-1:0] ram_wdata = tb.dut.u_pf.g_bank[gb].g_way[gw].u_ram.wdata;
      wire [ENTRY_W-1:0] entry;
      wire cerr;
      wire uerr;

      vhn_secded_dec #(
          .DATA_W (ENTRY_W),
          .CHECK_W(PFE_ECC_W)
      ) u_dec (
          .data(ram_wdata[ENTRY_W-1:0]),
          .check(ram_wdata[ENTRY_W+:PFE_ECC_W]),
          .data_out(entry),
          .cerr(cerr),
          .uerr(uerr)
      );

      always @(posedge clk)
        if (ram_ce === 1'b1 && ram_we === 1'b1) pf_write(gb, gw, int'(ram_addr), entry, cerr, uerr);
    end
  end
`endif

  // the socket is listed as owner or sharer of the line's valid entry
  function automatic bit pf_lists(longint local_line, int socket);
    int set;
    int bank;
    int row;
    logic [TAG_W-1:0] tag;
    set = int'(local_line % PF_SETS);
    bank = set % PF_BANKS;
    row = set / PF_BANKS;
    tag = TAG_W'(local_line >> SET_W);
    for (int w = 0; w < PF_WAYS; w++) begin
      logic [ENTRY_W-1:0] e;
      logic [1:0] state;
      if (!pf_words[bank][w].exists(row) || pf_written_at[bank][w][row] < pf_cleared_at) continue;
      e = pf_words[bank][w][row];
      state = e[PFE_STATE_LSB+:PFE_STATE_W];
      if (state == PFS_I || e[PFE_TAG_LSB+:TAG_W] != tag) continue;
      if (state inside {PFS_EM, PFS_O} && int'(e[PFE_OWNER_LSB+:PFE_OWNER_W]) == socket) return 1;
      if (state inside {PFS_O, PFS_S} && e[PFE_SHARERS_LSB+socket]) return 1;
    end
    return 0;
  endfunction

  // an uncorrectable filter error sends the home to broadcast mode, which only a new warm-up leaves
  int uerr_mode_epoch = -1;

`ifndef VHN_NETLIST
  // a grant's window closes when the filter reports its transaction's update written
  always @(posedge clk)
    if (tb.dut.u_pf.pf_upd_done_valid === 1'b1) inclusion_update_done(int'(tb.dut.u_pf.pf_upd_done_tid));

  always @(posedge clk)
    if (tb.dut.u_pf.pf_ecc_uerr === 1'b1) begin
      uerr_mode_epoch = mode_epoch;
      uerr_epoch = mode_epoch;
    end
`endif

  // in directed mode every valid copy and every write-back still holding data is listed in the filter
  bit inclusion_reported[NUM_PORTS][longint];

  function automatic void inclusion_holder(int p, lineaddr_t line, string how);
    if (grant_window[p].exists(longint'(line))) begin
      if (cycle - grant_window[p][longint'(line)].at > age_limit) begin
        tb_error($sformatf("port %0d line %h: no probe-filter update for the grant of htag %0d after %0d cycles",
                           p, line, grant_window[p][longint'(line)].tid, age_limit));
        grant_window[p].delete(longint'(line));
      end
      return;
    end
    inclusion_checked++;
    inclusion_checked_port[p]++;
    if (!pf_lists(sys_to_local(line), port_socket[p]) && !inclusion_reported[p].exists(longint'(line))) begin
      tb_error($sformatf("port %0d (socket %0d) holds line %h %s but no probe-filter entry lists it", p,
                         port_socket[p], line, how));
      inclusion_reported[p][longint'(line)] = 1;
    end
  endfunction

  function automatic void inclusion_sweep();
    longint lines[$];
`ifdef VHN_NETLIST
    return;
`endif
    if (!inclusion_active() || uerr_mode_epoch == mode_epoch) return;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!inclusion_port(p)) continue;
      cache_keys(p, lines);
      foreach (lines[k]) inclusion_holder(p, lineaddr_t'(lines[k]), "cached");
      wbbuf_keys(p, lines);
      foreach (lines[k])
        if (!wbbuf[p][lines[k]].given) inclusion_holder(p, lineaddr_t'(lines[k]), "in its write-back buffer");
    end
    inclusion_sweeps++;
  endfunction

  // REQ credits returned, and write responses matched to their write addresses by AWID
  longint aw_line[int];
  longint aw_at[int];

  always @(posedge clk) begin
    if (tb.home_ready === 1'b1)
      for (int p = 0; p < NUM_PORTS; p++)
        if (tb.req_in_credit[p] === 1'b1) begin
          req_credits_seen[p]++;
          if (req_credits_seen[p] > REQ_BUF_DEPTH) pick_cycle[p][req_credits_seen[p]-REQ_BUF_DEPTH-1] = cycle;
        end
    if (tb.m_axi_awvalid === 1'b1 && tb.m_axi_awready === 1'b1) begin
      aw_line[int'(tb.m_axi_awid)] = longint'(tb.m_axi_awaddr >> LINE_OFF_W);
      aw_at[int'(tb.m_axi_awid)] = cycle;
    end
    if (tb.m_axi_bvalid === 1'b1 && tb.m_axi_bready === 1'b1 && aw_line.exists(int'(tb.m_axi_bid)))
      order_write_responded(aw_line[int'(tb.m_axi_bid)], aw_at[int'(tb.m_axi_bid)]);
  end

  // memory writes of the traced line, address and data paired in order
  longint trace_aw[$];
  bit trace_wuser[$];

  always @(posedge clk)
    if (trace_line >= 0) begin
      if (tb.m_axi_awvalid === 1'b1 && tb.m_axi_awready === 1'b1)
        trace_aw.push_back(longint'(tb.m_axi_awaddr >> LINE_OFF_W));
      if (tb.m_axi_wvalid === 1'b1 && tb.m_axi_wready === 1'b1) trace_wuser.push_back(tb.m_axi_wuser === 1'b1);
      while (trace_aw.size() > 0 && trace_wuser.size() > 0)
        trace(local_to_sys(trace_aw.pop_front()), $sformatf("memory write, poisoned %0d", trace_wuser.pop_front()));
      if (tb.m_axi_bvalid === 1'b1 && tb.m_axi_bready === 1'b1 && aw_line.exists(int'(tb.m_axi_bid)))
        trace(local_to_sys(aw_line[int'(tb.m_axi_bid)]), "memory write response");
    end

  // probes, answers, memory reads, link_up, BUSY and irq_error, for the status of reads after a loss
  logic [NUM_PORTS-1:0] link_up_before = '1;
  logic busy_before = 1'b0;
  logic irq_before = 1'b0;

  always @(posedge clk) begin
    if (tb.home_ready === 1'b1) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (tb.prb_out_valid[p] === 1'b1) port_probe(p, unpack_prb(tb.prb_out_flit[p*PRB_W+:PRB_W]));
        if (tb.rsp_in_valid[p] === 1'b1) port_answer(p, unpack_rsp(tb.rsp_in_hdr[p*RSP_HDR_W+:RSP_HDR_W]));
      end
      if (tb.m_axi_arvalid === 1'b1 && tb.m_axi_arready === 1'b1)
        port_mem_read(int'(tb.m_axi_arid[HTAG_W-1:0]), longint'(tb.m_axi_araddr >> LINE_OFF_W));
      if (tb.m_axi_rvalid === 1'b1 && tb.m_axi_rready === 1'b1)
        port_mem_data(int'(tb.m_axi_rid[HTAG_W-1:0]), tb.m_axi_ruser === 1'b1 || tb.m_axi_rresp[1] === 1'b1);
      if (tb.reconfig_busy === 1'b0 && busy_before) port_busy_fell();
      if (tb.irq_error === 1'b1 && !irq_before) irq_rose_at = cycle;
      if (tb.irq_error !== 1'b1) irq_rose_at = -1;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (tb.link_up[p] === 1'b0 && link_up_before[p]) port_link_fell(p);
      if (tb.link_up[p] === 1'b1 && !link_up_before[p]) port_link_rose(p);
    end
    link_up_before = tb.link_up;
    busy_before = tb.reconfig_busy === 1'b1;
    irq_before = tb.irq_error === 1'b1;
  end

  final
    if (stat_status_poison + stat_status_free > 0)
      $display("%0d reads expected poisoned, %0d with either status left free after a loss", stat_status_poison,
               stat_status_free);

  // the refusal of a departing socket's cache reads ends once it has left SOCKET_EN, whether or not
  // the test told the model through socket_removed
  always @(negedge clk)
    for (int p = 0; p < NUM_PORTS; p++) if (grants_refused_after[p] >= 0 && !socket_enabled[p]) grants_refused_after[p] = -1;

  // a test that turns the sweeps off for speed still gets an inclusion check every 1,024 cycles
  always @(negedge clk) begin
    check_touched();
    if (cycle % (sweep_period > 0 ? sweep_period : 1024) == 0) inclusion_sweep();
  end

  always @(posedge clk) begin
    if (sweep_period > 0 && cycle % sweep_period == 0) sweep();
    if (cycle % 256 == 0) ages();
  end

endmodule
