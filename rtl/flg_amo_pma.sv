// Cacheable-memory check for atomics

module flg_amo_pma
  import flg_pkg::*;
#(
    parameter logic [PMA_REGIONS-1:0][PA_WIDTH-1:0] PMA_BASE = PMA_BASE_DEFAULT,
    parameter logic [PMA_REGIONS-1:0][PA_WIDTH-1:0] PMA_LIMIT = PMA_LIMIT_DEFAULT,
    parameter logic [PMA_REGIONS-1:0][PMA_CLASS_WIDTH-1:0] PMA_CLASS = PMA_CLASS_DEFAULT
) (
    input  logic [PA_WIDTH-1:0] pa,
    output logic                cacheable
);

  // Match the regions; they never overlap
  always_comb begin
    cacheable = 1'b0;
    for (int region = 0; region < PMA_REGIONS; region++) begin
      if (pa >= PMA_BASE[region] && pa < PMA_LIMIT[region] &&
          pma_class_e'(PMA_CLASS[region]) == PMA_MEMORY) begin
        cacheable = 1'b1;
      end
    end
  end

endmodule
