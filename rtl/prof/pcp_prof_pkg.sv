package pcp_prof_pkg;

  import pcp_pkg::*;

  // the patterns a node's slice of the mask matches
  typedef struct packed {
    logic spc;
    logic rep;
    logic all_info;
    logic all_frozen;
  } node_flags_t;

  // flags of a parent from those of its left and right children. The left REP and right SPC
  // flags are not read, because neither pattern can continue into a parent.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic node_flags_t merge_flags(node_flags_t left, node_flags_t right);
    node_flags_t flags;
    flags.all_frozen = left.all_frozen && right.all_frozen;
    flags.all_info   = left.all_info && right.all_info;
    flags.rep        = left.all_frozen && right.rep;
    flags.spc        = left.spc && right.all_info;
    return flags;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // record of a node of length 2^level, in the order of precedence of the node types
  function automatic rec_e node_code(int unsigned level, node_flags_t left, node_flags_t right);
    node_flags_t flags;
    flags = merge_flags(left, right);
    if (flags.all_frozen) begin
      return REC_RATE0;
    end else if (flags.all_info) begin
      return REC_RATE1;
    end else if (flags.rep) begin
      return REC_REP;
    end else if (flags.spc && level >= 2) begin
      return REC_SPC;
    end else if (level == 3 && left.rep && right.spc) begin
      return REC_REPSPC;
    end else if (level == 1 && left.all_info && right.all_frozen) begin
      return REC_LEAF_IF;
    end
    return REC_INTERNAL;
  endfunction

endpackage
