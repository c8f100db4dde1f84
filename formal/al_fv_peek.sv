// Flattened view of a few memory rows, bound into a module so that a proof
// can name them
module al_fv_peek #(
    parameter WIDTH = 8,
    parameter ROWS  = 2
) (
    input logic [ROWS*WIDTH-1:0] rows
);
endmodule
