module vhn_axi_mem (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   arvalid,
    output logic                                   arready,
    input  logic [      vhn_tb_pkg::AXI_ID_W-1:0]  arid,
    input  logic [  vhn_tb_pkg::LOCAL_ADDR_W-1:0]  araddr,
    input  logic [                          7:0]   arlen,
    input  logic [                          2:0]   arsize,
    input  logic [                          1:0]   arburst,
    output logic                                   rvalid,
    input  logic                                   rready,
    output logic [      vhn_tb_pkg::AXI_ID_W-1:0]  rid,
    output logic [     vhn_tb_pkg::LINE_BITS-1:0]  rdata,
    output logic [                          1:0]   rresp,
    output logic                                   rlast,
    output logic                                   ruser,
    input  logic                                   awvalid,
    output logic                                   awready,
    input  logic [      vhn_tb_pkg::AXI_ID_W-1:0]  awid,
    input  logic [  vhn_tb_pkg::LOCAL_ADDR_W-1:0]  awaddr,
    input  logic [                          7:0]   awlen,
    input  logic [                          2:0]   awsize,
    input  logic [                          1:0]   awburst,
    input  logic                                   wvalid,
    output logic                                   wready,
    input  logic [     vhn_tb_pkg::LINE_BITS-1:0]  wdata,
    input  logic [    vhn_tb_pkg::LINE_BYTES-1:0]  wstrb,
    input  logic                                   wlast,
    input  logic                                   wuser,
    output logic                                   bvalid,
    input  logic                                   bready,
    output logic [      vhn_tb_pkg::AXI_ID_W-1:0]  bid,
    output logic [                          1:0]   bresp
);

  import vhn_tb_pkg::*;
  import vhn_ref_pkg::*;

  typedef struct {
    int id;
    longint line;
    longint due;
    longint seq;
  } axi_op_t;

  typedef struct {
    line_t data;
    mask_t strb;
    bit user;
  } wbeat_t;

  axi_op_t rd_pend[$];
  axi_op_t aw_pend[$];
  wbeat_t w_pend[$];
  axi_op_t b_pend[$];
  int lines_writing[longint];
  longint seq;
  bit r_busy;
  bit b_busy;
  longint b_line;

  initial begin
    arready = 0;
    rvalid = 0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 0;
    ruser = 0;
    awready = 0;
    wready = 0;
    bvalid = 0;
    bid = '0;
    bresp = '0;
    seq = 0;
    r_busy = 0;
    b_busy = 0;
  end

  function automatic bit chance(int pct);
    return int'($urandom % 100) < pct;
  endfunction

  // oldest-first per ID, any order across IDs
  function automatic int pick(ref axi_op_t q[$]);
    int cand[$];
    foreach (q[i]) begin
      bit older_same_id;
      if (q[i].due > cycle) continue;
      older_same_id = 0;
      for (int j = 0; j < i; j++) if (q[j].id == q[i].id) older_same_id = 1;
      if (!older_same_id) cand.push_back(i);
      if (!mem_cfg.reorder && cand.size() > 0) break;
    end
    if (cand.size() == 0) return -1;
    return cand[$urandom % cand.size()];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arready <= 0;
      awready <= 0;
      wready <= 0;
      rvalid <= 0;
      bvalid <= 0;
      rd_pend.delete();
      aw_pend.delete();
      w_pend.delete();
      b_pend.delete();
      lines_writing.delete();
      r_busy = 0;
      b_busy = 0;
    end else begin
      int i;
      axi_op_t op;
      wbeat_t wb;

      // read address
      if (arvalid && arready) begin
        stat_ar++;
        if (arlen != 0 || arsize != AXI_SIZE_LINE || arburst != AXI_BURST_INCR || araddr[5:0] != 0)
          tb_error($sformatf("AR %h: len %0d size %0d burst %0d, expected one aligned line", araddr, arlen,
                             arsize, arburst));
        op.id = arid;
        op.line = longint'(araddr >> LINE_OFF_W);
        op.due = cycle + urange(mem_cfg.rd_lat_min, mem_cfg.rd_lat_max);
        op.seq = seq++;
        if (lines_writing.exists(op.line))
          tb_error($sformatf("AR for local line %h while a write to it awaits its response", op.line));
        if (arid[AXI_ID_W-1]) tb_error($sformatf("ARID %h has bit 7 set", arid));
        foreach (rd_pend[k]) if (rd_pend[k].id == op.id) tb_error($sformatf("ARID %h reused before its R beat", arid));
        if (r_busy && rid == arid && !(rvalid && rready)) tb_error($sformatf("ARID %h reused before its R beat", arid));
        rd_pend.push_back(op);
        if (lat_armed) begin
          longint lat;
          lat = cycle - 1 - last_req_in_cycle;
          lat_samples++;
          lat_sum += lat;
          if (lat > lat_max) lat_max = lat;
          lat_armed = 0;
        end
      end
      arready <= chance(mem_cfg.ar_ready_pct) &&
          (mem_cfg.ar_period < 2 || (cycle + 1) % mem_cfg.ar_period == 0);

      // read data, one line per cycle
      if (rvalid && rready) r_busy = 0;
      if (!r_busy) begin
        i = pick(rd_pend);
        if (i >= 0) begin
          op = rd_pend[i];
          rd_pend.delete(i);
          rvalid <= 1;
          rid <= op.id[AXI_ID_W-1:0];
          rdata <= mem_read(op.line);
          rresp <= mem_rresp.exists(op.line) ? mem_rresp[op.line] : AXI_RESP_OKAY;
          ruser <= mem_poison.exists(op.line) ? mem_poison[op.line] : 1'b0;
          rlast <= 1;
          r_busy = 1;
        end else rvalid <= 0;
      end

      // write address and data, paired in order
      if (awvalid && awready) begin
        stat_aw++;
        if (awlen != 0 || awsize != AXI_SIZE_LINE || awburst != AXI_BURST_INCR || awaddr[5:0] != 0)
          tb_error($sformatf("AW %h: len %0d size %0d burst %0d, expected one aligned line", awaddr, awlen,
                             awsize, awburst));
        op.id = awid;
        op.line = longint'(awaddr >> LINE_OFF_W);
        op.due = 0;
        op.seq = seq++;
        if (awid[AXI_ID_W-1:AXI_ID_W-2] != 0) tb_error($sformatf("AWID %h has bits 7:6 set", awid));
        if (lines_writing.exists(op.line))
          tb_error($sformatf("second write to local line %h on AXI before the first one's response", op.line));
        lines_writing[op.line] = 1;
        aw_pend.push_back(op);
      end
      if (wvalid && wready) begin
        if (!wlast) tb_error("W beat without WLAST on a one-beat burst");
        if (wstrb != '1) tb_error("W beat with a partial strobe");
        wb.data = wdata;
        wb.strb = wstrb;
        wb.user = wuser;
        w_pend.push_back(wb);
      end
      while (aw_pend.size() > 0 && w_pend.size() > 0) begin
        op = aw_pend.pop_front();
        wb = w_pend.pop_front();
        mem_store[op.line] = merge_line(mem_read(op.line), wb.data, wb.strb);
        if (wb.user) mem_poison[op.line] = 1;
        else if (mem_poison.exists(op.line)) mem_poison.delete(op.line);
        op.due = cycle + urange(mem_cfg.wr_lat_min, mem_cfg.wr_lat_max);
        b_pend.push_back(op);
      end
      awready <= chance(mem_cfg.aw_ready_pct);
      wready <= chance(mem_cfg.w_ready_pct);

      // write responses
      if (bvalid && bready) begin
        b_busy = 0;
        if (lines_writing.exists(b_line)) lines_writing.delete(b_line);
      end
      if (!b_busy) begin
        i = pick(b_pend);
        if (i >= 0) begin
          op = b_pend[i];
          b_pend.delete(i);
          b_line = op.line;
          bvalid <= 1;
          bid <= op.id[AXI_ID_W-1:0];
          bresp <= mem_bresp_err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          b_busy = 1;
        end else bvalid <= 0;
      end
    end
  end

endmodule
