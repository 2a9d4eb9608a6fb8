module vhn_global_chk (
    input logic clk
);

  import vhn_tb_pkg::*;
  import vhn_ref_pkg::*;

  // sweep period in cycles, 0 for event checks only
  int sweep_period = 1;
  // bound on any request's life, in cycles
  int age_limit = 20000;
  longint sweeps = 0;

  // every cached line: single writer or readers, and the line's value
  function automatic void sweep();
    bit seen[longint];
    longint lines[$];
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

  always @(negedge clk) check_touched();

  always @(posedge clk) begin
    if (sweep_period > 0 && cycle % sweep_period == 0) sweep();
    if (cycle % 256 == 0) ages();
  end

endmodule
