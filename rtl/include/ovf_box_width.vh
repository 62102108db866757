// ----------------------------------------------------------------------------
// ovf_box_width.vh: boxcar width decode
// ----------------------------------------------------------------------------
// Included inside a module body after ovf_params.vh.

// box width in samples, less one
function [WIDTH_W-1:0] box_width_less_one;
  input [BOX_W-1:0] box;
  begin
    case (box)
      4'd0:    box_width_less_one = 6'd0;
      4'd1:    box_width_less_one = 6'd1;
      4'd2:    box_width_less_one = 6'd2;
      4'd3:    box_width_less_one = 6'd3;
      4'd4:    box_width_less_one = 6'd5;
      4'd5:    box_width_less_one = 6'd7;
      4'd6:    box_width_less_one = 6'd11;
      4'd7:    box_width_less_one = 6'd15;
      4'd8:    box_width_less_one = 6'd23;
      default: box_width_less_one = 6'd31;
    endcase
  end
endfunction

// box width in samples
function [WIDTH_W-1:0] box_width;
  input [BOX_W-1:0] box;
  begin
    box_width = box_width_less_one(box) + 6'd1;
  end
endfunction
