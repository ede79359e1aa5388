// APB4 subordinate rules and the register side effects that software relies on.
// The assertions sample the reset that the design uses asynchronously.
/* verilator lint_off SYNCASYNCNET */
module rgv_lks_regs_chk (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        psel_i,
    input logic        penable_i,
    input logic        pwrite_i,
    input logic [11:0] paddr_i,
    input logic        pwdata_force,
    input logic [ 3:0] pstrb_i,
    input logic        pready_o,
    input logic        pslverr_o,
    input logic [ 1:0] rec_state_i,
    input logic        force_o,
    input logic        io_en_o,
    input logic [29:0] io_base_o,
    input logic [29:0] io_mask_o,
    input logic [ 3:0] retry_limit_o,
    input logic [ 3:0] irq_enable,
    input logic [ 3:0] irq_status,
    input logic [ 3:0] irq_set,
    input logic [31:0] cnt_fetch,
    input logic        irq_o
);

  // The map is every word from ID (0x000) to FATAL_INFO (0x048).
  logic access;
  logic mapped;
  logic bad;
  assign access = psel_i && penable_i && pready_o;
  assign mapped = paddr_i[1:0] == 2'b00 && paddr_i <= 12'h048;
  assign bad = !mapped || (pwrite_i && pstrb_i != 4'hF);

  // HANDSHAKE
  a_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !pready_o)
  else $error("PREADY high in reset");

  a_ready_after_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) |-> pready_o)
  else $error("PREADY low after the first cycle out of reset");

  a_error_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr_o |-> psel_i && penable_i)
  else $error("PSLVERR outside an access phase");

  a_error_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access |-> pslverr_o == bad)
  else $error("PSLVERR does not follow the address map and strobe rule");

  // An access that fails changes no configuration.
  a_error_no_change :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access && pwrite_i && bad |=> $stable(
      io_en_o
  ) && $stable(
      io_base_o
  ) && $stable(
      io_mask_o
  ) && $stable(
      retry_limit_o
  ) && $stable(
      irq_enable
  ) && !force_o)
  else $error("a refused write changed a register");

  // FORCED MISMATCH
  a_force_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) force_o |-> $past(
      access && pwrite_i && !bad && paddr_i == 12'h004 && pwdata_force && rec_state_i == 2'd0
  ))
  else $error("forced mismatch without a write of CTRL.FORCE while running");

  a_force_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) force_o |=> !force_o)
  else $error("forced mismatch longer than one cycle");

  // INTERRUPTS AND COUNTERS
  a_irq_set_wins :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |irq_set |=> (irq_status & $past(
      irq_set
  )) == $past(
      irq_set
  ))
  else $error("interrupt event lost to a clear in the same cycle");

  a_irq_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == |(irq_status & irq_enable))
  else $error("irq_o differs from the enabled status bits");

  a_counter_saturates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cnt_fetch == '1 && !(access && pwrite_i && !bad && paddr_i == 12'h020) |=> cnt_fetch == '1)
  else $error("saturated counter wrapped");

endmodule

bind rgv_lks_regs rgv_lks_regs_chk u_regs_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .psel_i(psel_i),
    .penable_i(penable_i),
    .pwrite_i(pwrite_i),
    .paddr_i(paddr_i),
    .pwdata_force(pwdata_i[0]),
    .pstrb_i(pstrb_i),
    .pready_o(pready_o),
    .pslverr_o(pslverr_o),
    .rec_state_i(rec_state_i),
    .force_o(force_o),
    .io_en_o(io_en_o),
    .io_base_o(io_base_o),
    .io_mask_o(io_mask_o),
    .retry_limit_o(retry_limit_o),
    .irq_enable(regs_irq_enable_q),
    .irq_status(regs_irq_status_q),
    .irq_set(regs_irq_set),
    .cnt_fetch(regs_cnt_fetch_q),
    .irq_o(irq_o)
);
