// Golden state: words change only by a write or a scrub correction, and writes come only from events.
// The assertions sample the reset that the design uses asynchronously.
/* verilator lint_off SYNCASYNCNET */
module rgv_lks_ckpt_chk #(
    parameter int WORDS  = 41,
    parameter int WORD_W = 39
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    boot_i,
    input logic                    run_i,
    input logic                    retire_ev_i,
    input logic                    src_any_i,
    input logic [       WORDS-1:0] event_we,
    input logic [       WORDS-1:0] scrub_we,
    input logic                    scrub_single,
    input logic [             1:0] pend,
    input logic [WORDS*WORD_W-1:0] words
);

  localparam int MINSTRET = 38;
  localparam int MINSTRETH = 39;
  localparam int NPC = 40;
  localparam int MSTATUS = 31;
  localparam logic [WORD_W-1:0] MSTATUS_RESET = {7'b000_0011, 32'h0000_1800};

  // TESTBENCH SWITCHES
  // The testbench sets these around a deposit that breaks the check on purpose.
  bit [WORDS-1:0] word_upset = '0;  // a deposit into the word, until the next edge
  bit count_upset = '0;  // a deposit into minstret or minstreth, until both are clean and nothing is held

  // WRITE SOURCES
  for (genvar w = 0; w < WORDS; w++) begin : g_word
    logic event_ok;
    if (w == NPC) begin : g_npc
      assign event_ok = (retire_ev_i && !src_any_i && run_i) || boot_i;
    end else if (w == MINSTRET || w == MINSTRETH) begin : g_count
      assign event_ok = (retire_ev_i && !src_any_i && run_i) || pend != 2'd0;
    end else begin : g_other
      assign event_ok = retire_ev_i && !src_any_i && run_i;
    end

    a_write_from_event :
    assert property (@(posedge clk_i) disable iff (!rst_ni) event_we[w] |-> event_ok)
    else $error("golden word %0d written without an event that takes effect", w);

    a_changed_by_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni || word_upset[w])
        words[w*WORD_W+:WORD_W] != $past(
        words[w*WORD_W+:WORD_W]
    ) |-> $past(
        event_we[w] || scrub_we[w]
    ))
    else $error("golden word %0d changed without a write", w);
  end

  a_scrub_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|scrub_we) |-> scrub_single)
  else $error("scrub wrote a word that had no single-bit error");

  a_no_held_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni || count_upset) pend == 2'd0)
  else $error("minstret increments held back without an upset");

  // RESET CHECKPOINT
  a_reset_checkpoint :
  assert property (@(posedge clk_i) !rst_ni |-> words[MSTATUS*WORD_W+:WORD_W] == MSTATUS_RESET
      && words[MSTATUS*WORD_W-1:0] == '0)
  else $error("golden state in reset is not the reset checkpoint");

endmodule

bind rgv_lks_ckpt rgv_lks_ckpt_chk u_ckpt_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .boot_i(boot_i),
    .run_i(run_i),
    .retire_ev_i(retire_ev_i),
    .src_any_i(src_any_i),
    .event_we(ckpt_event_we),
    .scrub_we(ckpt_scrub_we),
    .scrub_single(ckpt_scrub_single),
    .pend(ckpt_pend),
    .words({
      g_word[40].word_q,
      g_word[39].word_q,
      g_word[38].word_q,
      g_word[37].word_q,
      g_word[36].word_q,
      g_word[35].word_q,
      g_word[34].word_q,
      g_word[33].word_q,
      g_word[32].word_q,
      g_word[31].word_q,
      g_word[30].word_q,
      g_word[29].word_q,
      g_word[28].word_q,
      g_word[27].word_q,
      g_word[26].word_q,
      g_word[25].word_q,
      g_word[24].word_q,
      g_word[23].word_q,
      g_word[22].word_q,
      g_word[21].word_q,
      g_word[20].word_q,
      g_word[19].word_q,
      g_word[18].word_q,
      g_word[17].word_q,
      g_word[16].word_q,
      g_word[15].word_q,
      g_word[14].word_q,
      g_word[13].word_q,
      g_word[12].word_q,
      g_word[11].word_q,
      g_word[10].word_q,
      g_word[9].word_q,
      g_word[8].word_q,
      g_word[7].word_q,
      g_word[6].word_q,
      g_word[5].word_q,
      g_word[4].word_q,
      g_word[3].word_q,
      g_word[2].word_q,
      g_word[1].word_q,
      g_word[0].word_q
    })
);
