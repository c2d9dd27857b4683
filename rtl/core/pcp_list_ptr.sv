`include "pcp_assert.svh"

module pcp_list_ptr
  import pcp_pkg::*;
  import pcp_core_pkg::*;
#(
  localparam int unsigned GROUPS = COPY_CYCLES_LONG,
  localparam int unsigned GROUP_W = $clog2(GROUPS)
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  input  logic               start_i,

  // pointer update of an issued step, with abort already applied
  input  ptr_set_t           set_i,

  // copy of rows from their composed origins: whole rows at short lists, or one column group a
  // cycle at long lists
  input  logic               copy_row_i,
  input  logic               copy_col_i,
  input  logic [GROUP_W-1:0] group_i,
  input  active_t            rows_i,
  input  path_t [L_MAX-1:0]  origin_i,

  output ptr_tab_t           ptr_o
);

  localparam int unsigned KINDS = 3;
  localparam int unsigned GROUP_STAGES = (STAGES + GROUPS - 1) / GROUPS;
  localparam int unsigned SHORT_L = 1 << LIST_SHORT_LOG2;

  typedef path_t [KINDS-1:0][GROUP_STAGES-1:0] cols_t;

  ptr_tab_t ptr_q;

  // the columns of the current group in every row, then the origin's columns for each row. A
  // column is read and written in the same cycle, so no row can see another row's copy, and a
  // row's other columns keep their values.
  cols_t [L_MAX-1:0]    group_cols;
  cols_t [L_MAX-1:0]    picked;
  ptr_row_t [L_MAX-1:0] copied;

  always_comb begin
    group_cols = '0;
    for (int unsigned q = 0; q < L_MAX; q++) begin
      for (int unsigned i = 0; i < GROUP_STAGES; i++) begin
        for (int unsigned g = 0; g < GROUPS; g++) begin
          int unsigned s;
          s = i * GROUPS + g;
          if (s < STAGES && group_i == GROUP_W'(g)) begin
            group_cols[q][0][i] = ptr_q[q].alpha[s];
            group_cols[q][1][i] = ptr_q[q].bl[s];
            group_cols[q][2][i] = ptr_q[q].br[s];
          end
        end
      end
    end
    for (int unsigned r = 0; r < L_MAX; r++) begin
      picked[r] = group_cols[origin_i[r]];
    end

    copied = ptr_q;
    for (int unsigned r = 0; r < L_MAX; r++) begin
      for (int unsigned i = 0; i < GROUP_STAGES; i++) begin
        for (int unsigned g = 0; g < GROUPS; g++) begin
          int unsigned s;
          s = i * GROUPS + g;
          if (s < STAGES && group_i == GROUP_W'(g)) begin
            copied[r].alpha[s] = picked[r][0][i];
            copied[r].bl[s]    = picked[r][1][i];
            copied[r].br[s]    = picked[r][2][i];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= '0;
    end else if (start_i) begin
      for (int unsigned p = 0; p < L_MAX; p++) begin
        ptr_q[p].alpha <= {STAGES{path_t'(p)}};
        ptr_q[p].bl    <= {STAGES{path_t'(p)}};
        ptr_q[p].br    <= {STAGES{path_t'(p)}};
      end
    end else if (copy_row_i) begin
      for (int unsigned r = 0; r < SHORT_L; r++) begin
        if (ACTIVE_W'(r) < rows_i) begin
          ptr_q[r] <= ptr_q[origin_i[r][LIST_SHORT_LOG2-1:0]];
        end
      end
    end else if (copy_col_i) begin
      for (int unsigned r = 0; r < L_MAX; r++) begin
        if (ACTIVE_W'(r) < rows_i) begin
          ptr_q[r] <= copied[r];
        end
      end
    end else if (set_i.valid && set_i.stage != '0) begin
      unique case (set_i.op)
        OP_F: begin
          ptr_q[set_i.path].alpha[set_i.stage-1] <= set_i.path;
        end
        OP_G: begin
          ptr_q[set_i.path].alpha[set_i.stage-1] <= set_i.path;
          ptr_q[set_i.path].bl[set_i.stage-1]    <= set_i.path;
        end
        OP_RATE1, OP_SPC: begin
          ptr_q[set_i.path].bl[set_i.stage-1] <= set_i.path;
          ptr_q[set_i.path].br[set_i.stage-1] <= set_i.path;
        end
        OP_LEAF_IF: begin
          ptr_q[set_i.path].bl[0] <= set_i.path;
        end
        default: ;
      endcase
    end
  end

  assign ptr_o = ptr_q;

  // checks
  logic short_origins;

  always_comb begin
    short_origins = rows_i <= ACTIVE_W'(SHORT_L);
    for (int unsigned r = 0; r < L_MAX; r++) begin
      if (ACTIVE_W'(r) < rows_i && origin_i[r] >= path_t'(SHORT_L)) begin
        short_origins = 1'b0;
      end
    end
  end

  `PCP_ASSERT(copy_short_a, !copy_row_i || short_origins, clk_i, rst_ni)
  `PCP_ASSERT(copy_one_a, !(copy_row_i && copy_col_i), clk_i, rst_ni)
  `PCP_ASSERT(copy_no_set_a, !((copy_row_i || copy_col_i) && (set_i.valid || start_i)), clk_i,
              rst_ni)
  `PCP_ASSERT(copy_rows_a,
              !(copy_row_i || copy_col_i) || (rows_i != '0 && rows_i <= ACTIVE_W'(L_MAX)), clk_i,
              rst_ni)

endmodule
