// Active copy of a shadow table, switched at an event boundary.
module lst_tab_reg
  import lst_pkg::*;
#(
    parameter type T = logic [7:0]
) (
    input  logic clk,
    input  logic rst_n,
    input  T     shadow,
    input  ver_t shadow_version,
    input  logic boundary,        // the stage starts an event this cycle
    input  ver_t event_version,
    input  logic force_load,      // commit bound with nothing in flight
    output T     active,
    output ver_t version
);

  logic load;

  // A stage that meets an event of another version takes the shadow. The
  // shadow stays write-protected until every stage has done so, so it
  // always holds the tables of that version.
  assign load = force_load || (boundary && (event_version != version));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active  <= '0;
      version <= '0;
    end else if (load) begin
      active  <= shadow;
      version <= shadow_version;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_version_match :
  assert property (@(posedge clk) disable iff (!rst_n)
    boundary && !force_load && (event_version != version) |-> event_version == shadow_version);
`endif

endmodule
