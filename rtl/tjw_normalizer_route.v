// Moves of the first compaction steps, found from the survivor flags and the
// low distance bits alone. They settle early, so registered ahead of the
// compaction they spare its first steps the wait for the moves before them.

`include "tjw_defs.vh"

module tjw_normalizer_route #(
    parameter LANES = 32,
    parameter STEPS = 2
) (
    input  wire [           LANES-1:0] alive,
    input  wire [LANES*`TJW_POS_W-1:0] distance,
    output reg  [     LANES*STEPS-1:0] stay,
    output reg  [     LANES*STEPS-1:0] take
);

  localparam POS_W = `TJW_POS_W;

  reg     [      LANES-1:0] route_valid;
  reg     [LANES*STEPS-1:0] route_shift;
  reg     [      LANES-1:0] moved_valid;
  reg     [LANES*STEPS-1:0] moved_shift;
  integer                   i;
  integer                   s;

  always @* begin
    route_valid = alive;
    for (i = 0; i < LANES; i = i + 1) begin
      route_shift[i*STEPS+:STEPS] = distance[i*POS_W+:STEPS];
    end
    for (s = 0; s < STEPS; s = s + 1) begin
      moved_valid = {LANES{1'b0}};
      moved_shift = {(LANES * STEPS) {1'b0}};
      for (i = 0; i < LANES; i = i + 1) begin
        stay[s*LANES+i] = route_valid[i] && !route_shift[i*STEPS+s];
        take[s*LANES+i] = (i + (1 << s) < LANES) && route_valid[i+(1<<s)] &&
            route_shift[(i+(1<<s))*STEPS+s];
        if (stay[s*LANES+i]) begin
          moved_valid[i] = 1'b1;
          moved_shift[i*STEPS+:STEPS] = route_shift[i*STEPS+:STEPS];
        end
        if ((i + (1 << s) < LANES) && take[s*LANES+i]) begin
          moved_valid[i] = 1'b1;
          moved_shift[i*STEPS+:STEPS] = route_shift[(i+(1<<s))*STEPS+:STEPS];
        end
      end
      route_valid = moved_valid;
      route_shift = moved_shift;
    end
  end

endmodule
