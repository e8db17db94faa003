// opah_sticky_cover: the test plan's status_clear race on a sticky flag bank: clear and a new set
// at the same edge. Bound to every opah_sticky by opah_plan_cover_binds.sv.
module opah_sticky_cover #(
    parameter int WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] sticky_set,
    input logic             sticky_clear
);

  c_clear_races_set :
  cover property (@(posedge clk) disable iff (!rst_n) sticky_clear && (|sticky_set));

endmodule
