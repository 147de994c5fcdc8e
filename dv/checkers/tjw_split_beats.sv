// Beats in and out per segment, to spot a beat that a unit split

module tjw_split_beats (
    input  logic clk,
    input  logic rst_n,
    input  logic in_fire,
    input  logic in_last,
    input  logic out_fire,
    input  logic out_last,
    input  logic out_full,
    output logic split
);

  int   in_beats_reg;
  int   out_beats_reg;
  int   segment_beats [$];
  logic full_beat_seen_reg;

  // A segment that left in more beats than it came in, with a full beat among
  // them, had a beat split. The flag follows the segment's last beat by one
  // cycle.
  always @(posedge clk) begin
    split <= 1'b0;
    if (!rst_n) begin
      in_beats_reg = 0;
      out_beats_reg = 0;
      full_beat_seen_reg = 1'b0;
      segment_beats.delete();
    end else begin
      if (in_fire) begin
        if (in_last) begin
          segment_beats.push_back(in_beats_reg + 1);
          in_beats_reg = 0;
        end else begin
          in_beats_reg = in_beats_reg + 1;
        end
      end
      if (out_fire) begin
        if (out_full) full_beat_seen_reg = 1'b1;
        if (out_last) begin
          if (segment_beats.size() > 0 && out_beats_reg + 1 > segment_beats.pop_front() &&
              full_beat_seen_reg) begin
            split <= 1'b1;
          end
          out_beats_reg = 0;
          full_beat_seen_reg = 1'b0;
        end else begin
          out_beats_reg = out_beats_reg + 1;
        end
      end
    end
  end

endmodule
