// Stored micro-ops moved down by a number of slots.
module cfe_uc_shift
  import cfe_pkg::*;
#(
    parameter int unsigned InN    = 24,  // slots in
    parameter int unsigned OutN   = 15,  // leading slots out
    parameter int unsigned ShiftW = 3    // bits of the shift count
) (
    input  cfe_uop_store_t [   InN-1:0] uop_i,
    input  logic           [ShiftW-1:0] shift_i,
    output cfe_uop_store_t [  OutN-1:0] uop_o
);

  // Slots past the end of the input come in as zero
  always_comb begin
    cfe_uop_store_t [InN-1:0] shifted;
    shifted = uop_i;
    for (int unsigned b = 0; b < ShiftW; b++) begin
      if (shift_i[b]) begin
        for (int unsigned m = 0; m < InN; m++) begin
          shifted[m] = (m + (1 << b) < InN) ? shifted[m+(1<<b)] : '0;
        end
      end
    end
    for (int unsigned m = 0; m < OutN; m++) begin
      uop_o[m] = (m < InN) ? shifted[m] : '0;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (ShiftW > 0 && OutN > 0)
    else $error("a shift needs a count and an output");
  end
`endif

endmodule
