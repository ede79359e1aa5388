// Read rule: a checked source read finds every write of its EG by an older in-flight instruction already made.
/* verilator lint_off SYNCASYNCNET */
module rgv_read_chk #(
    parameter int NU = 5,
    parameter int NRD = 3,
    parameter int NWR = 2,
    parameter int NEG = 128,
    parameter int EGA_W = 7,
    parameter int ROB_W = 3
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    ds_valid,
    input logic [         NEG-1:0] ds_inc,
    input logic [       ROB_W-1:0] ds_rob,
    input logic [       ROB_W-1:0] rob_head,
    input logic [         NWR-1:0] wp_valid,
    input logic [   NWR*EGA_W-1:0] wp_addr,
    input logic [   NWR*ROB_W-1:0] wp_rob,
    input logic [          NU-1:0] cpl_valid,
    input logic [    NU*ROB_W-1:0] cpl_rob,
    input logic                    flush,
    input logic                    squash,
    input logic [      NU*NRD-1:0] rd_chk,
    input logic [      NU*NRD-1:0] rd_early,
    input logic [          NU-1:0] gnt,
    input logic [      NU*NRD-1:0] req_rd_en,
    input logic [NU*NRD*EGA_W-1:0] req_rd_addr,
    input logic [      NU*NRD-1:0] req_rd_chk,
    input logic [    NU*ROB_W-1:0] req_rob,
    input logic [          NU-1:0] req_first,
    input logic [          NU-1:0] ds_unit_valid,
    input logic [          NU-1:0] kill,
    input logic [         NWR-1:0] wp_fail,
    input logic                    sb_double_upset
);

  localparam int ROB_DEPTH = 1 << ROB_W;

  // WRITES STILL OWED
  // Set for the EGs a writer is dispatched to write, cleared as each write is
  // made, and cleared for the whole instruction when it completes or is
  // flushed.
  logic [NEG-1:0] owed_q[ROB_DEPTH];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < ROB_DEPTH; k++) owed_q[k] <= '0;
    end else if (flush) begin
      for (int k = 0; k < ROB_DEPTH; k++) owed_q[k] <= '0;
    end else begin
      for (int p = 0; p < NWR; p++) begin
        if (wp_valid[p]) owed_q[wp_rob[p*ROB_W+:ROB_W]][wp_addr[p*EGA_W+:EGA_W]] <= 1'b0;
      end
      for (int u = 0; u < NU; u++) begin
        if (cpl_valid[u]) owed_q[cpl_rob[u*ROB_W+:ROB_W]] <= '0;
      end
      if (ds_valid) owed_q[ds_rob] <= ds_inc;
    end
  end

  // CHECKED READS OF THE MICRO-OPS GRANTED IN THE LAST CYCLE
  // Every checked read is judged from the grant, chain-register reads
  // included, against the writes owed by instructions older than the reader.
  // An early-chain read takes the write that lands in its read cycle, so
  // that write counts as made for it. A read the register file passes on to
  // its guard vote must be one of them.
  logic [NU*NRD-1:0] granted_chk_q;
  logic [NU*NRD*EGA_W-1:0] granted_addr_q;
  logic [NU*ROB_W-1:0] granted_rob_q;
  logic [NEG-1:0] owed_older[NU];
  logic [NEG-1:0] owed_after[NU];
  logic [NEG-1:0] landing[ROB_DEPTH];  // EGs each ROB entry's writes reach in this cycle
  logic early_chain;
  logic stray_array;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_chk_q <= '0;
      granted_addr_q <= '0;
      granted_rob_q <= '0;
    end else begin
      for (int u = 0; u < NU; u++) begin
        granted_chk_q[u*NRD+:NRD] <= req_rd_en[u*NRD+:NRD] & req_rd_chk[u*NRD+:NRD] & {NRD{gnt[u]}};
      end
      granted_addr_q <= req_rd_addr;
      granted_rob_q <= req_rob;
    end
  end

  // age counted from the ROB head
  function automatic int age(logic [ROB_W-1:0] rob, logic [ROB_W-1:0] head);
    return int'(ROB_W'(rob - head));
  endfunction

  always_comb begin
    early_chain = 1'b0;
    stray_array = 1'b0;
    for (int k = 0; k < ROB_DEPTH; k++) landing[k] = '0;
    for (int p = 0; p < NWR; p++) begin
      if (wp_valid[p]) landing[wp_rob[p*ROB_W+:ROB_W]][wp_addr[p*EGA_W+:EGA_W]] = 1'b1;
    end
    for (int u = 0; u < NU; u++) begin
      owed_older[u] = '0;
      owed_after[u] = '0;
      for (int k = 0; k < ROB_DEPTH; k++) begin
        if (age(ROB_W'(k), rob_head) < age(granted_rob_q[u*ROB_W+:ROB_W], rob_head)) begin
          owed_older[u] = owed_older[u] | owed_q[k];
          owed_after[u] = owed_after[u] | (owed_q[k] & ~landing[k]);
        end
      end
      for (int s = 0; s < NRD; s++) begin
        if (granted_chk_q[u*NRD+s]) begin
          if (rd_early[u*NRD+s] ? owed_after[u][granted_addr_q[(u*NRD+s)*EGA_W+:EGA_W]]
                                : owed_older[u][granted_addr_q[(u*NRD+s)*EGA_W+:EGA_W]])
            early_chain = 1'b1;
        end
      end
    end
    for (int s = 0; s < NU * NRD; s++) begin
      if (rd_chk[s] && !granted_chk_q[s]) stray_array = 1'b1;
    end
  end

  // Reads squashed in the read stage are repeated after the rewind, so they
  // are not judged.
  // A first micro-op is granted only in the cycle its unit receives the
  // instruction.
  a_first_with_dispatch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt & req_first & ~ds_unit_valid) == '0)
  else $error("first micro-op granted without its dispatch");

  // An early-chain read in RD takes the word of a write landing in the same
  // cycle. If a port suppresses its write then, the reader is killed in EX.
  for (genvar slot = 0; slot < NU * NRD; slot++) begin : g_early
    a_early_suppressed_killed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_early[slot] && |wp_fail && !squash && !flush |=> kill[slot/NRD] || flush)
    else $error("early-chain read of a suppressed write was not killed");
  end

  // A deliberate upset that can pass a read before its trap excuses the read
  // rule through the block checker's flag, and the guard-vote part stays on.
  a_read_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !squash && !flush |-> (!early_chain || sb_double_upset) && !stray_array)
  else $error("checked read of an element group that another in-flight writer has not yet written, or an ungranted one");

endmodule

bind rgv_top rgv_read_chk u_read_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .ds_valid   (sb_ds_valid),
    .ds_inc     (sb_inc),
    .ds_rob     (ds_rob),
    .rob_head   (rob_head),
    .wp_valid   (wp_valid),
    .wp_addr    (wp_addr),
    .wp_rob     (wp_rob),
    .cpl_valid  (cpl_valid),
    .cpl_rob    (cpl_rob),
    .flush      (flush),
    .squash     (rp_squash),
    .rd_chk     (u_vrf.rd_chk_rd),
    .rd_early   (u_vrf.rd_early_rd),
    .gnt        (gr_gnt),
    .req_rd_en  (gr_rd_en),
    .req_rd_addr(gr_rd_addr),
    .req_rd_chk (gr_rd_chk),
    .req_rob    (gr_rob),
    .req_first  (gr_first),
    .ds_unit_valid(ds_valid),
    .kill       (rp_kill),
    .wp_fail    (u_vrf.wp_fail),
    .sb_double_upset(u_top_chk.sb_double_upset)
);
