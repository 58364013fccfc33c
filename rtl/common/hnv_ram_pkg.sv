// ASAP7 macro shapes and the shape choice of the RAM wrappers.
package hnv_ram_pkg;

  typedef enum logic {
    RamSinglePort,  // fakeram7
    RamOneReadOneWrite  // fakeregfile
  } hnv_ram_kind_e;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned area;   // Liberty area in 0.01 um2
  } hnv_ram_shape_t;

  localparam int unsigned RamMacroOverhead = 5000;

  // MACRO TABLES
  function automatic int unsigned hnv_ram_num_shapes(hnv_ram_kind_e kind);
    return kind == RamSinglePort ? 9 : 3;
  endfunction

  function automatic hnv_ram_shape_t hnv_ram_shape(hnv_ram_kind_e kind, int unsigned index);
    if (kind == RamSinglePort) begin
      case (index)
        0: return '{depth: 256, width: 256, area: 275188};
        1: return '{depth: 64, width: 256, area: 151741};
        2: return '{depth: 2048, width: 39, area: 335386};
        3: return '{depth: 256, width: 32, area: 34398};
        4: return '{depth: 256, width: 34, area: 36548};
        5: return '{depth: 128, width: 64, area: 34398};
        6: return '{depth: 64, width: 21, area: 5644};
        7: return '{depth: 64, width: 25, area: 6718};
        default: return '{depth: 64, width: 28, area: 7525};
      endcase
    end
    case (index)
      0: return '{depth: 128, width: 64, area: 27519};
      1: return '{depth: 64, width: 64, area: 22932};
      default: return '{depth: 32, width: 46, area: 8241};
    endcase
  endfunction

  // SHAPE CHOICE
  // The flow keeps arrays of up to 4,096 bits in flops.
  function automatic bit hnv_ram_use_macro(int unsigned depth, int unsigned width);
    return depth * width > 4096;
  endfunction

  // Smallest total area, then fewest macros. Each macro is charged 50 um2 on
  // top of its own area for the halo and pin access around it.
  function automatic hnv_ram_shape_t hnv_ram_best_shape(hnv_ram_kind_e kind, int unsigned depth,
                                                        int unsigned width);
    int unsigned best_area = '1;
    int unsigned best_count = '1;
    int unsigned best = 0;
    for (int unsigned index = 0; index < hnv_ram_num_shapes(kind); index++) begin
      hnv_ram_shape_t candidate = hnv_ram_shape(kind, index);
      int unsigned count = ((depth + candidate.depth - 1) / candidate.depth) *
          ((width + candidate.width - 1) / candidate.width);
      int unsigned area = count * (candidate.area + RamMacroOverhead);
      if (area < best_area || (area == best_area && count < best_count)) begin
        best_area = area;
        best_count = count;
        best = index;
      end
    end
    return hnv_ram_shape(kind, best);
  endfunction

endpackage
