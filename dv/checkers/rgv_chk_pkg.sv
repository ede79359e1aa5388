// Destination element groups of a dispatched instruction, shared by the block checkers.
package rgv_chk_pkg;

`include "rgv_defines.vh"

  localparam int NEG = RGV_NEG;

  typedef enum logic [1:0] {
    DEST_NONE,
    DEST_BODY,
    DEST_ELEM0
  } dest_kind_e;

  // DESTINATION OF A DISPATCHED INSTRUCTION
  // Every EG of the destination group that holds a body element is written
  // once. Element 0 is the only body element of a reduction and of vmv.s.x.
  function automatic dest_kind_e dest_kind(input int unit, input logic [5:0] op);
    case (unit)
      RGV_UNIT_ALU0, RGV_UNIT_ALU1, RGV_UNIT_MUL: dest_kind = DEST_BODY;
      RGV_UNIT_RDP: begin
        if (op == RGV_RDP_SLIDEUP || op == RGV_RDP_SLIDEDOWN) dest_kind = DEST_BODY;
        else if (op == RGV_RDP_MVXS) dest_kind = DEST_NONE;
        else dest_kind = DEST_ELEM0;
      end
      default: dest_kind = (op == RGV_LSU_LOAD) ? DEST_BODY : DEST_NONE;
    endcase
  endfunction

  // First element written. vslideup leaves the elements below its offset
  // unchanged, as it does those below vstart.
  function automatic int first_element(input int unit, input logic [5:0] op,
                                       input logic [8:0] vstart, input logic [31:0] scalar);
    first_element = int'(vstart);
    if (unit == RGV_UNIT_RDP && op == RGV_RDP_SLIDEUP && scalar > 32'(vstart)) begin
      first_element = (scalar > 32'(RGV_VLEN)) ? RGV_VLEN : int'(scalar);
    end
  endfunction

  // bits per destination element, 1 for a mask
  function automatic int dest_width(input int unit, input logic [5:0] op, input logic [1:0] sew,
                                    input logic [1:0] mop, input logic [1:0] eew);
    int single_width;
    single_width = 8 << sew;
    dest_width   = single_width;
    case (unit)
      RGV_UNIT_ALU0, RGV_UNIT_ALU1: begin
        if (op >= RGV_ALU_WADDU && op <= RGV_ALU_WSUB) dest_width = 2 * single_width;
        else if (op >= RGV_ALU_MSEQ && op <= RGV_ALU_MSGT) dest_width = 1;
      end
      RGV_UNIT_MUL: begin
        if (op >= RGV_MUL_WMUL && op <= RGV_MUL_WMULSU) dest_width = 2 * single_width;
      end
      RGV_UNIT_RDP: begin
        if (op == RGV_RDP_WREDSUMU || op == RGV_RDP_WREDSUM) dest_width = 2 * single_width;
      end
      default: begin
        if (mop != RGV_MOP_INDEXED) dest_width = 8 << eew;
      end
    endcase
  endfunction

  // EGs of a group at register base that hold an element in [first, last)
  function automatic logic [NEG-1:0] element_egs(input int base, input int width, input int first,
                                                 input int last);
    element_egs = '0;
    if (first < last) begin
      for (int eg = (first * width) / RGV_EG_W; eg <= ((last - 1) * width) / RGV_EG_W; eg++) begin
        element_egs[(RGV_EGS*base+eg)%NEG] = 1'b1;
      end
    end
  endfunction

  function automatic logic [NEG-1:0] written_egs(input dest_kind_e kind, input int base,
                                                 input int width, input int first,
                                                 input int last);
    case (kind)
      DEST_BODY: written_egs = element_egs(base, width, first, last);
      DEST_ELEM0: written_egs = element_egs(base, width, 0, int'(first < last));
      default: written_egs = '0;
    endcase
  endfunction

endpackage
