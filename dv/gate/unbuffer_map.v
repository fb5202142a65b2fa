// Buffer and delay cells of SG13G2 as plain connections, for techmap.

(* techmap_celltype = "sg13g2_buf_1 sg13g2_buf_2 sg13g2_buf_4 sg13g2_buf_8 sg13g2_buf_16 sg13g2_dlygate4sd1_1 sg13g2_dlygate4sd2_1 sg13g2_dlygate4sd3_1" *)
module unbuffer_cell (
    input  wire A,
    output wire X
);

  assign X = A;

endmodule
