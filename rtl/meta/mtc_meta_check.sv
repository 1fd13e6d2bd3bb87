// Fill checker: SECDED correction in one cycle, the range rules on the
// corrected entry in the next
module mtc_meta_check
  import mtc_pkg::*;
  import mtc_meta_pkg::*;
#(
    parameter int unsigned Mshrs = mtc_pkg::Mshrs,
    localparam int unsigned MshrBits = $clog2(Mshrs)
) (
    input logic     clk_i,
    input logic     rst_ni,
    input mtc_cfg_t cfg_i,

    input logic                       valid_i,
    input logic        [MshrBits-1:0] index_i,
    input meta_entry_t                entry_i,
    input logic                       slverr_i,

    output logic                         valid_o,
    output logic         [ MshrBits-1:0] index_o,
    output meta_fields_t                 fields_o,
    output logic                         dirty_o,
    output err_code_e                    code_o,
    output logic         [SyndromeW-1:0] syndrome_o
);
  `include "mtc_assert.svh"

  localparam int unsigned RegionW = SectorCountW + 3;
  localparam int unsigned OffsetW = SectorW + 1;

  // Class region ends and base residues, from static configuration. Each
  // takes two registered steps, because the flow maps adders to ripple chains.
  logic [NumClasses-1:0][RegionW-1:0] region_span_q;
  logic [NumClasses-1:0][RegionW-1:0] region_end_q;
  logic [NumClasses-1:0][SectorW-1:0] region_base;
  logic [           3:0]              base_mod3_class3_q;
  logic [           3:0]              base_mod3_class6_q;
  logic [           3:0]              base_mod5_q;
  logic [           3:0]              base_mod7_q;

  always_comb begin
    region_base[0] = '0;
    for (int size_class = 1; size_class < NumClasses; size_class++) begin
      region_base[size_class] = cfg_i.class_sector_base[size_class];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_span_q      <= '0;
      region_end_q       <= '0;
      base_mod3_class3_q <= '0;
      base_mod3_class6_q <= '0;
      base_mod5_q        <= '0;
      base_mod7_q        <= '0;
    end else begin
      region_span_q[0] <= '0;
      region_end_q[0]  <= '0;
      for (int size_class = 1; size_class < NumClasses; size_class++) begin
        region_span_q[size_class] <= RegionW'(cfg_i.class_slot_count[size_class])
            * RegionW'(size_class);
        region_end_q[size_class] <= RegionW'(region_base[size_class]) + region_span_q[size_class];
      end
      base_mod3_class3_q <= residue(region_base[3], 3);
      base_mod3_class6_q <= residue(region_base[6], 3);
      base_mod5_q        <= residue(region_base[5], 5);
      base_mod7_q        <= residue(region_base[7], 7);
    end
  end

  // Correction
  meta_fields_t       corrected;
  logic               single;
  logic               double;
  logic         [7:0] syndrome;

  mtc_secded_dec u_dec (
      .entry_i        (entry_i),
      .fields_o       (corrected),
      .corrected_o    (single),
      .uncorrectable_o(double),
      .syndrome_o     (syndrome)
  );

  logic                        valid_q;
  logic         [MshrBits-1:0] index_q;
  meta_fields_t                fields_q;
  logic                        single_q;
  logic                        double_q;
  logic                        slverr_q;
  logic         [         7:0] syndrome_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      index_q    <= index_i;
      fields_q   <= corrected;
      single_q   <= single;
      double_q   <= double;
      slverr_q   <= slverr_i;
      syndrome_q <= syndrome;
    end
  end

  // A slot of class c starts a whole number of c sectors into the region, so
  // its sector and the region base have the same residue modulo c. Residues
  // come from digit sums (4, 8 and 16 are each 1 more than a multiple of 3, 7
  // and 5), so no divider is needed, and the sector's residue is found
  // without first subtracting the base.
  function automatic int unsigned digit_sum(input int unsigned value,
                                            input int unsigned digit_bits);
    int unsigned sum;
    sum = 0;
    for (int unsigned shift = 0; shift < 32; shift += digit_bits) begin
      sum += (value >> shift) & ((1 << digit_bits) - 1);
    end
    return sum;
  endfunction

  function automatic logic [3:0] residue(input logic [SectorW-1:0] sector,
                                         input int unsigned modulus);
    int unsigned value;
    int unsigned sum;
    value = 32'(sector);
    case (modulus)
      3:       sum = digit_sum(digit_sum(digit_sum(value, 2), 2), 2);
      5:       sum = digit_sum(digit_sum(digit_sum(value, 4), 4), 4);
      default: sum = digit_sum(digit_sum(digit_sum(value, 3), 3), 3);
    endcase
    if (sum >= 2 * modulus) sum -= 2 * modulus;
    if (sum >= modulus) sum -= modulus;
    return 4'(sum);
  endfunction

  logic slot_aligned;

  always_comb begin
    case (fields_q.size_class)
      3'd2:    slot_aligned = (fields_q.sector[0] == region_base[2][0]);
      3'd3:    slot_aligned = (residue(fields_q.sector, 3) == base_mod3_class3_q);
      3'd4:    slot_aligned = (fields_q.sector[1:0] == region_base[4][1:0]);
      3'd5:    slot_aligned = (residue(fields_q.sector, 5) == base_mod5_q);
      3'd6: begin
        slot_aligned = (fields_q.sector[0] == region_base[6][0]) &&
            (residue(fields_q.sector, 3) == base_mod3_class6_q);
      end
      3'd7:    slot_aligned = (residue(fields_q.sector, 7) == base_mod7_q);
      default: slot_aligned = 1'b1;
    endcase
  end

  // Range rules
  logic               out_of_range;
  logic [RegionW-1:0] run_end;
  logic [OffsetW-1:0] offset;

  assign run_end = RegionW'(fields_q.sector) + RegionW'(fields_q.size_class);
  assign offset  = {1'b0, fields_q.sector} - {1'b0, region_base[fields_q.size_class]};

  always_comb begin
    out_of_range = (fields_q.reserved != '0);
    if (fields_q.state == PageNear) begin
      out_of_range |= (FrameCountW'(fields_q.frame) >= cfg_i.frame_count);
    end
    if (fields_q.state == PageFar) begin
      if (fields_q.size_class == '0 || fields_q.length == '0) begin
        out_of_range = 1'b1;
      end else begin
        out_of_range |= ({fields_q.length, 3'b0} > {fields_q.size_class, 12'b0});
        out_of_range |= offset[OffsetW-1];
        out_of_range |= (run_end > region_end_q[fields_q.size_class]);
        out_of_range |= !slot_aligned;
      end
    end
  end

  // Outcome
  always_comb begin
    valid_o    = valid_q;
    index_o    = index_q;
    fields_o   = fields_q;
    dirty_o    = 1'b0;
    code_o     = ErrNone;
    syndrome_o = {{(SyndromeW - 8) {1'b0}}, syndrome_q};
    if (slverr_q) begin
      fields_o = quarantined_fields();
      dirty_o  = 1'b1;
      code_o   = ErrMetaFillSlverr;
    end else if (double_q) begin
      fields_o = quarantined_fields();
      dirty_o  = 1'b1;
      code_o   = ErrMetaUncorrected;
    end else if (out_of_range) begin
      fields_o = quarantined_fields();
      dirty_o  = 1'b1;
      code_o   = ErrMetaRange;
    end else if (single_q) begin
      dirty_o = 1'b1;
      code_o  = ErrMetaCorrected;
    end
  end

  `MTC_ASSERT(KnownWhenValid, !valid_i || !$isunknown(entry_i), clk_i, rst_ni)
endmodule
