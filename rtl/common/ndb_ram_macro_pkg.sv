// RAM macro tables and selection
package ndb_ram_macro_pkg;

  localparam int MAX_MACRO_KINDS = 9;

  // Shape of one macro, its footprint in square microns with the 2 um
  // placement halo on every side
  typedef struct packed {
    int depth;
    int width;
    int cost;
  } macro_shape_t;

  // Number the kinds upwards, so that each list reads in kind order
  /* verilator lint_off ASCRANGE */
  typedef macro_shape_t [0:MAX_MACRO_KINDS-1] macro_list_t;
  /* verilator lint_on ASCRANGE */

  // Single-port macros, in the order of ndb_ram_sp_macro
  localparam int SP_MACRO_KINDS = 9;
  localparam macro_list_t SP_MACROS = '{
      '{depth: 256, width: 256, cost: 3278},
      '{depth: 64, width: 256, cost: 1892},
      '{depth: 256, width: 32, cost: 569},
      '{depth: 256, width: 34, cost: 595},
      '{depth: 2048, width: 39, cost: 4151},
      '{depth: 128, width: 64, cost: 530},
      '{depth: 64, width: 21, cost: 145},
      '{depth: 64, width: 25, cost: 171},
      '{depth: 64, width: 28, cost: 186}
  };

  // Register-file macros with one read and one write port, in the order of
  // ndb_ram_1r1w_macro. The entries past the last kind are never read.
  localparam int R1W_MACRO_KINDS = 3;
  localparam macro_list_t R1W_MACROS = '{
      '{depth: 128, width: 64, cost: 465},
      '{depth: 64, width: 64, cost: 396},
      '{depth: 32, width: 46, cost: 210},
      '{depth: 0, width: 0, cost: 0},
      '{depth: 0, width: 0, cost: 0},
      '{depth: 0, width: 0, cost: 0},
      '{depth: 0, width: 0, cost: 0},
      '{depth: 0, width: 0, cost: 0},
      '{depth: 0, width: 0, cost: 0}
  };

  // Name the register-file kinds
  // R1W_AUTO lets the footprint decide. A build need not name every kind.
  localparam int R1W_AUTO = -1;
  /* verilator lint_off UNUSEDPARAM */
  localparam int R1W_128X64 = 0;
  localparam int R1W_64X64 = 1;
  localparam int R1W_32X46 = 2;
  /* verilator lint_on UNUSEDPARAM */

  // Pick the kind of least total footprint, then of fewest instances
  function automatic int pick_macro(macro_list_t shapes, int kinds, int width, int depth);
    int best_kind = 0;
    int best_cost = 0;
    int best_count = 0;
    for (int kind = 0; kind < kinds; kind++) begin
      int columns = (width + shapes[kind].width - 1) / shapes[kind].width;
      int rows = (depth + shapes[kind].depth - 1) / shapes[kind].depth;
      int count = columns * rows;
      int cost = count * shapes[kind].cost;
      if (kind == 0 || cost < best_cost || (cost == best_cost && count < best_count)) begin
        best_kind  = kind;
        best_cost  = cost;
        best_count = count;
      end
    end
    return best_kind;
  endfunction

endpackage
