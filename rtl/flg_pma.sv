// Physical memory attribute lookup

module flg_pma
  import flg_pkg::*;
#(
    parameter logic [PMA_REGIONS-1:0][PA_WIDTH-1:0] PMA_BASE = PMA_BASE_DEFAULT,
    parameter logic [PMA_REGIONS-1:0][PA_WIDTH-1:0] PMA_LIMIT = PMA_LIMIT_DEFAULT,
    parameter logic [PMA_REGIONS-1:0][PMA_CLASS_WIDTH-1:0] PMA_CLASS = PMA_CLASS_DEFAULT
) (
    // The offset bits within a line do not take part, because regions are whole lines
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [PA_WIDTH-1:0] pa,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                cacheable,
    output logic                access_fault
);

  logic [    PMA_REGIONS-1:0] in_region;
  logic [PMA_CLASS_WIDTH-1:0] region_class;

  // Compare the line address with every region
  always_comb begin
    for (int r = 0; r < PMA_REGIONS; r++) begin
      in_region[r] = pa[PA_WIDTH-1:LINE_OFFSET_WIDTH] >= PMA_BASE[r][PA_WIDTH-1:LINE_OFFSET_WIDTH]
          && pa[PA_WIDTH-1:LINE_OFFSET_WIDTH] < PMA_LIMIT[r][PA_WIDTH-1:LINE_OFFSET_WIDTH];
    end
  end

  // Merge the classes, which is exact because regions do not overlap
  always_comb begin
    region_class = PMA_NONE;
    for (int r = 0; r < PMA_REGIONS; r++) begin
      if (in_region[r]) region_class = region_class | PMA_CLASS[r];
    end
  end

  assign cacheable = region_class == PMA_MEMORY;
  assign access_fault = region_class == PMA_NONE;

endmodule
