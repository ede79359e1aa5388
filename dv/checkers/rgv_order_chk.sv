// Write order per EG: no write passes an older reader's read or an older writer's write of the same EG.
/* verilator lint_off SYNCASYNCNET */
module rgv_order_chk (
    input logic clk_i,
    input logic rst_ni,

    // dispatch bus and ROB allocation
    input logic [ 4:0] ds_valid,
    input logic [ 5:0] ds_op,
    input logic [ 1:0] ds_opnd,
    input logic        ds_masked,
    input logic        ds_wide_vs2,
    input logic [ 4:0] ds_vd,
    input logic [ 4:0] ds_vs1,
    input logic [ 4:0] ds_vs2,
    input logic [31:0] ds_scalar,
    input logic [ 1:0] ds_sew,
    input logic [ 9:0] ds_vl,
    input logic [ 8:0] ds_vstart,
    input logic [ 2:0] ds_rob,
    input logic [ 1:0] ds_mop,
    input logic [ 1:0] ds_eew,
    input logic        alloc_valid,
    input logic [ 2:0] rob_tail,

    // micro-op grants and replay
    input logic [  4:0] gr_gnt,
    input logic [ 14:0] gr_rd_en,
    input logic [104:0] gr_rd_addr,
    input logic [ 14:0] gr_rob,
    input logic [  4:0] rp_kill,
    input logic         rp_squash,

    // write reports, completion and traps
    input logic [ 1:0] wp_valid,
    input logic [13:0] wp_addr,
    input logic [ 5:0] wp_rob,
    input logic [ 4:0] cpl_valid,
    input logic [14:0] cpl_rob,
    input logic        flush,
    input logic        cmt_restore,

    // a deliberate two-copy scoreboard upset, from the block checker's flag
    input logic sb_double_upset
);

  `include "rgv_defines.vh"

  import rgv_chk_pkg::dest_kind;
  import rgv_chk_pkg::dest_width;
  import rgv_chk_pkg::element_egs;
  import rgv_chk_pkg::first_element;
  import rgv_chk_pkg::written_egs;

  localparam int NU = RGV_NUNIT;
  localparam int NRD = RGV_NRD;
  localparam int NWR = RGV_NWR;
  localparam int NEG = RGV_NEG;
  localparam int EGA_W = RGV_EGA_W;
  localparam int ROB_W = RGV_ROB_W;
  localparam int ROB_DEPTH = RGV_ROB_DEPTH;

  int unsigned cycle;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // WRITES OF A DISPATCHED INSTRUCTION
  // The EGs the block checker expects the instruction to write.
  function automatic logic [NEG-1:0] write_set(input int unit, input logic [5:0] op,
                                               input logic [4:0] vd, input logic [31:0] scalar,
                                               input logic [1:0] sew, input int vl,
                                               input logic [8:0] vstart, input logic [1:0] mop,
                                               input logic [1:0] eew);
    write_set = written_egs(dest_kind(unit, op), int'(vd), dest_width(unit, op, sew, mop, eew),
                            first_element(unit, op, vstart, scalar), vl);
  endfunction

  // READS OF A DISPATCHED INSTRUCTION
  // The source EGs that hold an element from vstart to vl-1, at each
  // source's EEW, and the v0 EGs of those elements' mask bits. The
  // reduction and permute unit's reads depend on the offset and on element
  // 0 alone, so they are judged only when they are made (see below).
  function automatic logic [NEG-1:0] read_set(input int unit, input logic [5:0] op,
                                              input logic [1:0] opnd, input logic masked,
                                              input logic wide_vs2, input logic [4:0] vd,
                                              input logic [4:0] vs1, input logic [4:0] vs2,
                                              input logic [1:0] sew, input int vl,
                                              input int vstart, input logic [1:0] mop,
                                              input logic [1:0] eew);
    int single_width;
    int vs2_width;
    int data_width;
    logic move;
    single_width = 8 << sew;
    vs2_width = wide_vs2 ? 2 * single_width : single_width;
    read_set = '0;
    if (vstart < vl) begin
      case (unit)
        RGV_UNIT_ALU0, RGV_UNIT_ALU1, RGV_UNIT_MUL: begin
          move = unit != RGV_UNIT_MUL && op == RGV_ALU_MERGE && !masked;
          if (!move) read_set |= element_egs(int'(vs2), vs2_width, vstart, vl);
          if (opnd == RGV_OPND_VV) read_set |= element_egs(int'(vs1), single_width, vstart, vl);
          if (unit == RGV_UNIT_MUL && (op == RGV_MUL_MACC || op == RGV_MUL_NMSAC)) begin
            read_set |= element_egs(int'(vd), single_width, vstart, vl);
          end
          if (masked) read_set |= element_egs(0, 1, vstart, vl);
        end
        RGV_UNIT_LSU: begin
          data_width = (mop == RGV_MOP_INDEXED) ? single_width : 8 << eew;
          if (op == RGV_LSU_STORE) read_set |= element_egs(int'(vd), data_width, vstart, vl);
          if (mop == RGV_MOP_INDEXED) read_set |= element_egs(int'(vs2), 8 << eew, vstart, vl);
          if (masked) read_set |= element_egs(0, 1, vstart, vl);
        end
        default: read_set = '0;
      endcase
    end
  endfunction

  // PER-INSTRUCTION RECORD
  // Indexed by ROB entry and built from unit-boundary nets only: the
  // dispatch bus, the allocation, the grants with the kills and squashes of
  // the micro-ops they granted, the write-port reports, completions and
  // flush. No scoreboard state, ready bit or unit counter is read. A record
  // stays live from dispatch until a flush or a new allocation of its entry,
  // so a younger instruction's writes are still seen after it completes.
  logic                live_q      [ROB_DEPTH];
  logic                completed_q [ROB_DEPTH];
  int unsigned         age_q       [ROB_DEPTH];  // dispatch order
  int                  unit_q      [ROB_DEPTH];
  logic [     NEG-1:0] reads_q     [ROB_DEPTH];  // EGs it must read
  logic [     NEG-1:0] writes_q    [ROB_DEPTH];  // EGs it must write
  logic [     NEG-1:0] read_q      [ROB_DEPTH];  // read, and not killed or squashed since
  logic [     NEG-1:0] reached_q   [ROB_DEPTH];  // reached by a write port
  int unsigned         dispatches_q;

  // MICRO-OPS IN RD AND EX
  // A micro-op granted in cycle t reads in RD at t+1 and is in EX at t+2. A
  // squash discards the reads of every micro-op in RD, and a kill of a unit
  // discards those of its micro-op in EX and, by the rewind, in RD.
  logic [    NU*NRD-1:0] rd_valid_q;
  logic [NU*NRD*EGA_W-1:0] rd_addr_q;
  logic [  NU*ROB_W-1:0] rd_rob_q;
  logic [    NU*NRD-1:0] ex_valid_q;
  logic [NU*NRD*EGA_W-1:0] ex_addr_q;
  logic [  NU*ROB_W-1:0] ex_rob_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= '0;
      rd_addr_q  <= '0;
      rd_rob_q   <= '0;
      ex_valid_q <= '0;
      ex_addr_q  <= '0;
      ex_rob_q   <= '0;
    end else begin
      for (int unit = 0; unit < NU; unit++) begin
        for (int slot = 0; slot < NRD; slot++) begin
          rd_valid_q[unit*NRD+slot] <= gr_gnt[unit] && gr_rd_en[unit*NRD+slot];
          ex_valid_q[unit*NRD+slot] <= rd_valid_q[unit*NRD+slot] && !rp_squash && !rp_kill[unit];
        end
      end
      rd_addr_q <= gr_rd_addr;
      rd_rob_q  <= gr_rob;
      ex_addr_q <= rd_addr_q;
      ex_rob_q  <= rd_rob_q;
    end
  end

  // reads that stand at the end of this cycle, and reads taken back in it
  logic [NEG-1:0] read_now  [ROB_DEPTH];
  logic [NEG-1:0] read_kept [ROB_DEPTH];
  logic [NEG-1:0] read_lost [ROB_DEPTH];

  always_comb begin
    for (int rob = 0; rob < ROB_DEPTH; rob++) begin
      read_kept[rob] = '0;
      read_lost[rob] = '0;
    end
    for (int unit = 0; unit < NU; unit++) begin
      for (int slot = 0; slot < NRD; slot++) begin
        automatic int lane_slot = unit * NRD + slot;
        automatic logic [ROB_W-1:0] rd_rob = rd_rob_q[unit*ROB_W+:ROB_W];
        automatic logic [ROB_W-1:0] ex_rob = ex_rob_q[unit*ROB_W+:ROB_W];
        automatic logic [EGA_W-1:0] rd_eg = rd_addr_q[lane_slot*EGA_W+:EGA_W];
        automatic logic [EGA_W-1:0] ex_eg = ex_addr_q[lane_slot*EGA_W+:EGA_W];
        if (ex_valid_q[lane_slot] && rp_kill[unit]) read_lost[ex_rob][ex_eg] = 1'b1;
        if (rd_valid_q[lane_slot] && !rp_squash && !rp_kill[unit]) read_kept[rd_rob][rd_eg] = 1'b1;
      end
    end
    for (int rob = 0; rob < ROB_DEPTH; rob++) begin
      read_now[rob] = (read_q[rob] & ~read_lost[rob]) | read_kept[rob];
    end
  end

  // WRITE ORDER
  // A write of EG n by instruction Y is judged in the cycle of its report,
  // the cycle at whose end the array takes it. Restore writes from the undo
  // log are not instruction writes and are not reported here.
  //  - WAR: every older in-flight instruction that must read n has read it,
  //    in an earlier cycle or in RD in this one, and that read stands.
  //  - WAW: every older in-flight instruction that must write n has reached
  //    it with a write, suppressed ones included.
  //  - Neither passes the other afterwards: a read of n, made or made again
  //    in RD, finds no younger write of n, and a write of n finds no younger
  //    write of n before it. These hold for the reduction and permute
  //    unit's reads too, whose set is not predicted.
  logic  war_error;
  string war_error_text;
  logic  waw_error;
  string waw_error_text;

  always_comb begin
    war_error = 1'b0;
    war_error_text = "";
    waw_error = 1'b0;
    waw_error_text = "";
    for (int port = 0; port < NWR; port++) begin
      automatic int writer = int'(wp_rob[port*ROB_W+:ROB_W]);
      automatic int eg = int'(wp_addr[port*EGA_W+:EGA_W]);
      if (wp_valid[port] && !cmt_restore && live_q[writer]) begin
        for (int other = 0; other < ROB_DEPTH; other++) begin
          if (other != writer && live_q[other]) begin
            if (age_q[other] < age_q[writer] && !completed_q[other]) begin
              if (reads_q[other][eg] && !read_now[other][eg]) begin
                war_error = 1'b1;
                war_error_text = $sformatf(
                    "port %0d writes EG %0d for ROB %0d before the older ROB %0d (unit %0d) has read it",
                    port, eg, writer, other, unit_q[other]);
              end
              if (writes_q[other][eg] && !reached_q[other][eg]) begin
                waw_error = 1'b1;
                waw_error_text = $sformatf(
                    "port %0d writes EG %0d for ROB %0d before the older ROB %0d (unit %0d) has written it",
                    port, eg, writer, other, unit_q[other]);
              end
            end
            if (age_q[other] > age_q[writer] && reached_q[other][eg]) begin
              waw_error = 1'b1;
              waw_error_text = $sformatf(
                  "port %0d writes EG %0d for ROB %0d after the younger ROB %0d (unit %0d) wrote it",
                  port, eg, writer, other, unit_q[other]);
            end
          end
        end
      end
    end

    for (int unit = 0; unit < NU; unit++) begin
      for (int slot = 0; slot < NRD; slot++) begin
        automatic int reader = int'(rd_rob_q[unit*ROB_W+:ROB_W]);
        automatic int eg = int'(rd_addr_q[(unit*NRD+slot)*EGA_W+:EGA_W]);
        if (rd_valid_q[unit*NRD+slot] && live_q[reader]) begin
          for (int other = 0; other < ROB_DEPTH; other++) begin
            if (other != reader && live_q[other] && age_q[other] > age_q[reader]
                && reached_q[other][eg]) begin
              war_error = 1'b1;
              war_error_text = $sformatf(
                  "unit %0d (ROB %0d) slot %0d reads EG %0d after the younger ROB %0d wrote it",
                  unit, reader, slot, eg, other);
            end
          end
        end
      end
    end
  end

  // RECORD UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int rob = 0; rob < ROB_DEPTH; rob++) begin
        live_q[rob]      <= 1'b0;
        completed_q[rob] <= 1'b0;
        age_q[rob]       <= 0;
        unit_q[rob]      <= 0;
        reads_q[rob]     <= '0;
        writes_q[rob]    <= '0;
        read_q[rob]      <= '0;
        reached_q[rob]   <= '0;
      end
      dispatches_q <= 0;
    end else begin
      for (int rob = 0; rob < ROB_DEPTH; rob++) read_q[rob] <= read_now[rob];

      for (int port = 0; port < NWR; port++) begin
        if (wp_valid[port] && !cmt_restore) begin
          reached_q[wp_rob[port*ROB_W+:ROB_W]][wp_addr[port*EGA_W+:EGA_W]] <= 1'b1;
        end
      end

      for (int unit = 0; unit < NU; unit++) begin
        if (cpl_valid[unit]) completed_q[cpl_rob[unit*ROB_W+:ROB_W]] <= 1'b1;
      end

      // a flush discards every instruction in flight, the trapping one included
      if (flush) begin
        for (int rob = 0; rob < ROB_DEPTH; rob++) live_q[rob] <= 1'b0;
      end

      // an allocation without a unit (configuration, CSR, illegal) ends the
      // entry's old record
      if (alloc_valid) live_q[rob_tail] <= 1'b0;

      for (int unit = 0; unit < NU; unit++) begin
        if (ds_valid[unit]) begin
          live_q[ds_rob]      <= 1'b1;
          completed_q[ds_rob] <= 1'b0;
          age_q[ds_rob]       <= dispatches_q;
          unit_q[ds_rob]      <= unit;
          reads_q[ds_rob] <= read_set(unit, ds_op, ds_opnd, ds_masked, ds_wide_vs2, ds_vd, ds_vs1,
                                      ds_vs2, ds_sew, int'(ds_vl), int'(ds_vstart), ds_mop, ds_eew);
          writes_q[ds_rob] <= write_set(unit, ds_op, ds_vd, ds_scalar, ds_sew, int'(ds_vl),
                                        ds_vstart, ds_mop, ds_eew);
          read_q[ds_rob]      <= '0;
          reached_q[ds_rob]   <= '0;
        end
      end
      if (ds_valid != '0) dispatches_q <= dispatches_q + 1;
    end
  end

  // A deliberate two-copy scoreboard upset may let a micro-op through
  // before its trap, so both checks wait for the trap that clears the flag.
  a_war_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !sb_double_upset |-> !war_error)
  else $error("cycle %0d: a_war_order failed, the case is printed above", $sampled(cycle));

  a_waw_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !sb_double_upset |-> !waw_error)
  else $error("cycle %0d: a_waw_order failed, the case is printed above", $sampled(cycle));

  // The case behind a failure is printed at the edge that samples it,
  // because the assertion's action runs after the record has moved on.
  always_ff @(posedge clk_i) begin
    if (rst_ni && !sb_double_upset) begin
      if (war_error) $display("rgv_order_chk cycle %0d: %s", cycle, war_error_text);
      if (waw_error) $display("rgv_order_chk cycle %0d: %s", cycle, waw_error_text);
    end
  end

endmodule

bind rgv_top rgv_order_chk u_order_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ds_valid       (ds_valid),
    .ds_op          (ds_op),
    .ds_opnd        (ds_opnd),
    .ds_masked      (ds_masked),
    .ds_wide_vs2    (ds_wide_vs2),
    .ds_vd          (ds_vd),
    .ds_vs1         (ds_vs1),
    .ds_vs2         (ds_vs2),
    .ds_scalar      (ds_scalar),
    .ds_sew         (ds_sew),
    .ds_vl          (ds_vl),
    .ds_vstart      (ds_vstart),
    .ds_rob         (ds_rob),
    .ds_mop         (ds_mop),
    .ds_eew         (ds_eew),
    .alloc_valid    (alloc_valid),
    .rob_tail       (rob_tail),
    .gr_gnt         (gr_gnt),
    .gr_rd_en       (gr_rd_en),
    .gr_rd_addr     (gr_rd_addr),
    .gr_rob         (gr_rob),
    .rp_kill        (rp_kill),
    .rp_squash      (rp_squash),
    .wp_valid       (wp_valid),
    .wp_addr        (wp_addr),
    .wp_rob         (wp_rob),
    .cpl_valid      (cpl_valid),
    .cpl_rob        (cpl_rob),
    .flush          (flush),
    .cmt_restore    (cmt_restore),
    .sb_double_upset(u_top_chk.sb_double_upset)
);
