// Pipelined divisor reciprocal

module ldn_retry_recip
  import ldn_pkg::*;
#(
    parameter  int unsigned LATENCY = 9,
    localparam int unsigned ZEROS_W = $clog2(COUNT_W),
    localparam int unsigned INV_W   = 35
) (
    input  logic                            clk,
    input  logic [        1:0][COUNT_W-1:0] divisor,
    input  logic                            pick,
    output logic [  INV_W-1:0]              recip,
    output logic [ZEROS_W-1:0]              zeros
);

  localparam int unsigned STAGES = 9;
  localparam int unsigned AT_PICK = 3;
  localparam int unsigned INDEX_W = 8;
  localparam int unsigned INDEX_LSB = COUNT_W - 1 - INDEX_W;
  localparam int unsigned NORM_HALF_W = COUNT_W / 2;

  // First step. The seed times 2^33 is near one, so 2^33 - divisor x seed is held in 26
  // signed bits, which is exact over every divisor.
  localparam int unsigned Y0_W = 10;
  localparam int unsigned Y0_PART_W = NORM_HALF_W + Y0_W;
  localparam int unsigned Y0_ONE = 33;
  localparam int unsigned ERROR0_W = 26;
  localparam int unsigned STEP0_W = Y0_ONE + Y0_W + 1;
  localparam int unsigned STEP0_SHIFT = 23;

  // Second step. y1 times 2^43 is near one, and 2^43 - divisor x y1 lies in [0, 2^27).
  localparam int unsigned Y1_W = 20;
  localparam int unsigned Y1_HALF_W = Y1_W / 2;
  localparam int unsigned Y1_PART_W = NORM_HALF_W + Y1_HALF_W;
  localparam int unsigned Y1_ONE = 43;
  localparam int unsigned ERROR1_W = 27;
  localparam int unsigned ERROR1_PARTS = 3;
  localparam int unsigned ERROR1_PART_W = ERROR1_W / ERROR1_PARTS;
  localparam int unsigned FIX_PART_W = Y1_HALF_W + ERROR1_PART_W;
  localparam int unsigned STEP1_SHIFT = 29;
  localparam int unsigned STEP1_W = Y1_ONE + Y1_W;

  if (LATENCY != STAGES) begin : g_latency
    $error("ldn_retry_recip: LATENCY must equal the %0d pipeline stages", STAGES);
  end

  // Check that the halves and parts cover their operands
  if (2 * NORM_HALF_W != COUNT_W || ERROR1_PARTS * ERROR1_PART_W != ERROR1_W) begin : g_parts
    $error("ldn_retry_recip: the halves of the divisor or the parts of the error do not fit");
  end

  // Both divisors up to the pick
  logic        [           1:0][ZEROS_W-1:0] lead;
  logic        [           1:0][ZEROS_W-1:0] lead_q;
  logic        [           1:0][ZEROS_W-1:0] lead_dly_q;
  logic        [           1:0][COUNT_W-1:0] norm_q;
  logic        [           1:0][COUNT_W-1:0] norm_dly_q;
  logic        [           1:0][   Y0_W-1:0] seed_both_q;

  // The picked divisor
  logic        [   ZEROS_W-1:0]              zeros_q       [     AT_PICK:STAGES];
  logic        [   COUNT_W-1:0]              norm_pick_q   [  AT_PICK:AT_PICK+2];
  logic        [      Y0_W-1:0]              seed_q        [  AT_PICK:AT_PICK+1];
  logic        [ Y0_PART_W-1:0]              seed_both_part[                  2] [2];
  logic        [ Y0_PART_W-1:0]              seed_part_q   [                  2];
  logic signed [  ERROR0_W-1:0]              error0_q;
  logic        [      Y1_W-1:0]              y1_q;
  logic        [      Y1_W-1:0]              y1_dly_q      [AT_PICK+3:AT_PICK+5];
  logic        [ Y1_PART_W-1:0]              y1_part_q     [                  2] [2];
  logic        [  ERROR1_W-1:0]              error1_q;
  logic        [FIX_PART_W-1:0]              fix_part_q    [       ERROR1_PARTS] [2];
  logic        [     INV_W-1:0]              recip_q;

  logic        [      Y0_ONE:0]              seed_prod;
  logic signed [   STEP0_W-1:0]              step0;
  logic        [      Y1_ONE:0]              y1_prod;
  logic        [   STEP1_W-1:0]              step1;

  // Seed table, written by gen_recip_table.py
  function automatic logic [Y0_W-1:0] seed_of(input logic [INDEX_W-1:0] index);
    case (index)
      8'd0:   seed_of = 10'd1022;
      8'd1:   seed_of = 10'd1018;
      8'd2:   seed_of = 10'd1014;
      8'd3:   seed_of = 10'd1010;
      8'd4:   seed_of = 10'd1006;
      8'd5:   seed_of = 10'd1002;
      8'd6:   seed_of = 10'd998;
      8'd7:   seed_of = 10'd994;
      8'd8:   seed_of = 10'd991;
      8'd9:   seed_of = 10'd987;
      8'd10:  seed_of = 10'd983;
      8'd11:  seed_of = 10'd979;
      8'd12:  seed_of = 10'd976;
      8'd13:  seed_of = 10'd972;
      8'd14:  seed_of = 10'd969;
      8'd15:  seed_of = 10'd965;
      8'd16:  seed_of = 10'd961;
      8'd17:  seed_of = 10'd958;
      8'd18:  seed_of = 10'd954;
      8'd19:  seed_of = 10'd951;
      8'd20:  seed_of = 10'd948;
      8'd21:  seed_of = 10'd944;
      8'd22:  seed_of = 10'd941;
      8'd23:  seed_of = 10'd937;
      8'd24:  seed_of = 10'd934;
      8'd25:  seed_of = 10'd931;
      8'd26:  seed_of = 10'd927;
      8'd27:  seed_of = 10'd924;
      8'd28:  seed_of = 10'd921;
      8'd29:  seed_of = 10'd918;
      8'd30:  seed_of = 10'd914;
      8'd31:  seed_of = 10'd911;
      8'd32:  seed_of = 10'd908;
      8'd33:  seed_of = 10'd905;
      8'd34:  seed_of = 10'd902;
      8'd35:  seed_of = 10'd899;
      8'd36:  seed_of = 10'd896;
      8'd37:  seed_of = 10'd893;
      8'd38:  seed_of = 10'd890;
      8'd39:  seed_of = 10'd887;
      8'd40:  seed_of = 10'd884;
      8'd41:  seed_of = 10'd881;
      8'd42:  seed_of = 10'd878;
      8'd43:  seed_of = 10'd875;
      8'd44:  seed_of = 10'd872;
      8'd45:  seed_of = 10'd869;
      8'd46:  seed_of = 10'd866;
      8'd47:  seed_of = 10'd863;
      8'd48:  seed_of = 10'd860;
      8'd49:  seed_of = 10'd858;
      8'd50:  seed_of = 10'd855;
      8'd51:  seed_of = 10'd852;
      8'd52:  seed_of = 10'd849;
      8'd53:  seed_of = 10'd846;
      8'd54:  seed_of = 10'd844;
      8'd55:  seed_of = 10'd841;
      8'd56:  seed_of = 10'd838;
      8'd57:  seed_of = 10'd836;
      8'd58:  seed_of = 10'd833;
      8'd59:  seed_of = 10'd830;
      8'd60:  seed_of = 10'd828;
      8'd61:  seed_of = 10'd825;
      8'd62:  seed_of = 10'd823;
      8'd63:  seed_of = 10'd820;
      8'd64:  seed_of = 10'd817;
      8'd65:  seed_of = 10'd815;
      8'd66:  seed_of = 10'd812;
      8'd67:  seed_of = 10'd810;
      8'd68:  seed_of = 10'd807;
      8'd69:  seed_of = 10'd805;
      8'd70:  seed_of = 10'd802;
      8'd71:  seed_of = 10'd800;
      8'd72:  seed_of = 10'd798;
      8'd73:  seed_of = 10'd795;
      8'd74:  seed_of = 10'd793;
      8'd75:  seed_of = 10'd790;
      8'd76:  seed_of = 10'd788;
      8'd77:  seed_of = 10'd786;
      8'd78:  seed_of = 10'd783;
      8'd79:  seed_of = 10'd781;
      8'd80:  seed_of = 10'd779;
      8'd81:  seed_of = 10'd776;
      8'd82:  seed_of = 10'd774;
      8'd83:  seed_of = 10'd772;
      8'd84:  seed_of = 10'd769;
      8'd85:  seed_of = 10'd767;
      8'd86:  seed_of = 10'd765;
      8'd87:  seed_of = 10'd763;
      8'd88:  seed_of = 10'd760;
      8'd89:  seed_of = 10'd758;
      8'd90:  seed_of = 10'd756;
      8'd91:  seed_of = 10'd754;
      8'd92:  seed_of = 10'd752;
      8'd93:  seed_of = 10'd750;
      8'd94:  seed_of = 10'd747;
      8'd95:  seed_of = 10'd745;
      8'd96:  seed_of = 10'd743;
      8'd97:  seed_of = 10'd741;
      8'd98:  seed_of = 10'd739;
      8'd99:  seed_of = 10'd737;
      8'd100: seed_of = 10'd735;
      8'd101: seed_of = 10'd733;
      8'd102: seed_of = 10'd731;
      8'd103: seed_of = 10'd729;
      8'd104: seed_of = 10'd727;
      8'd105: seed_of = 10'd725;
      8'd106: seed_of = 10'd723;
      8'd107: seed_of = 10'd721;
      8'd108: seed_of = 10'd719;
      8'd109: seed_of = 10'd717;
      8'd110: seed_of = 10'd715;
      8'd111: seed_of = 10'd713;
      8'd112: seed_of = 10'd711;
      8'd113: seed_of = 10'd709;
      8'd114: seed_of = 10'd707;
      8'd115: seed_of = 10'd705;
      8'd116: seed_of = 10'd703;
      8'd117: seed_of = 10'd701;
      8'd118: seed_of = 10'd699;
      8'd119: seed_of = 10'd698;
      8'd120: seed_of = 10'd696;
      8'd121: seed_of = 10'd694;
      8'd122: seed_of = 10'd692;
      8'd123: seed_of = 10'd690;
      8'd124: seed_of = 10'd688;
      8'd125: seed_of = 10'd687;
      8'd126: seed_of = 10'd685;
      8'd127: seed_of = 10'd683;
      8'd128: seed_of = 10'd681;
      8'd129: seed_of = 10'd680;
      8'd130: seed_of = 10'd678;
      8'd131: seed_of = 10'd676;
      8'd132: seed_of = 10'd674;
      8'd133: seed_of = 10'd673;
      8'd134: seed_of = 10'd671;
      8'd135: seed_of = 10'd669;
      8'd136: seed_of = 10'd667;
      8'd137: seed_of = 10'd666;
      8'd138: seed_of = 10'd664;
      8'd139: seed_of = 10'd662;
      8'd140: seed_of = 10'd661;
      8'd141: seed_of = 10'd659;
      8'd142: seed_of = 10'd657;
      8'd143: seed_of = 10'd656;
      8'd144: seed_of = 10'd654;
      8'd145: seed_of = 10'd652;
      8'd146: seed_of = 10'd651;
      8'd147: seed_of = 10'd649;
      8'd148: seed_of = 10'd648;
      8'd149: seed_of = 10'd646;
      8'd150: seed_of = 10'd644;
      8'd151: seed_of = 10'd643;
      8'd152: seed_of = 10'd641;
      8'd153: seed_of = 10'd640;
      8'd154: seed_of = 10'd638;
      8'd155: seed_of = 10'd637;
      8'd156: seed_of = 10'd635;
      8'd157: seed_of = 10'd633;
      8'd158: seed_of = 10'd632;
      8'd159: seed_of = 10'd630;
      8'd160: seed_of = 10'd629;
      8'd161: seed_of = 10'd627;
      8'd162: seed_of = 10'd626;
      8'd163: seed_of = 10'd624;
      8'd164: seed_of = 10'd623;
      8'd165: seed_of = 10'd621;
      8'd166: seed_of = 10'd620;
      8'd167: seed_of = 10'd618;
      8'd168: seed_of = 10'd617;
      8'd169: seed_of = 10'd616;
      8'd170: seed_of = 10'd614;
      8'd171: seed_of = 10'd613;
      8'd172: seed_of = 10'd611;
      8'd173: seed_of = 10'd610;
      8'd174: seed_of = 10'd608;
      8'd175: seed_of = 10'd607;
      8'd176: seed_of = 10'd606;
      8'd177: seed_of = 10'd604;
      8'd178: seed_of = 10'd603;
      8'd179: seed_of = 10'd601;
      8'd180: seed_of = 10'd600;
      8'd181: seed_of = 10'd599;
      8'd182: seed_of = 10'd597;
      8'd183: seed_of = 10'd596;
      8'd184: seed_of = 10'd595;
      8'd185: seed_of = 10'd593;
      8'd186: seed_of = 10'd592;
      8'd187: seed_of = 10'd591;
      8'd188: seed_of = 10'd589;
      8'd189: seed_of = 10'd588;
      8'd190: seed_of = 10'd587;
      8'd191: seed_of = 10'd585;
      8'd192: seed_of = 10'd584;
      8'd193: seed_of = 10'd583;
      8'd194: seed_of = 10'd581;
      8'd195: seed_of = 10'd580;
      8'd196: seed_of = 10'd579;
      8'd197: seed_of = 10'd578;
      8'd198: seed_of = 10'd576;
      8'd199: seed_of = 10'd575;
      8'd200: seed_of = 10'd574;
      8'd201: seed_of = 10'd572;
      8'd202: seed_of = 10'd571;
      8'd203: seed_of = 10'd570;
      8'd204: seed_of = 10'd569;
      8'd205: seed_of = 10'd568;
      8'd206: seed_of = 10'd566;
      8'd207: seed_of = 10'd565;
      8'd208: seed_of = 10'd564;
      8'd209: seed_of = 10'd563;
      8'd210: seed_of = 10'd561;
      8'd211: seed_of = 10'd560;
      8'd212: seed_of = 10'd559;
      8'd213: seed_of = 10'd558;
      8'd214: seed_of = 10'd557;
      8'd215: seed_of = 10'd555;
      8'd216: seed_of = 10'd554;
      8'd217: seed_of = 10'd553;
      8'd218: seed_of = 10'd552;
      8'd219: seed_of = 10'd551;
      8'd220: seed_of = 10'd550;
      8'd221: seed_of = 10'd548;
      8'd222: seed_of = 10'd547;
      8'd223: seed_of = 10'd546;
      8'd224: seed_of = 10'd545;
      8'd225: seed_of = 10'd544;
      8'd226: seed_of = 10'd543;
      8'd227: seed_of = 10'd542;
      8'd228: seed_of = 10'd541;
      8'd229: seed_of = 10'd539;
      8'd230: seed_of = 10'd538;
      8'd231: seed_of = 10'd537;
      8'd232: seed_of = 10'd536;
      8'd233: seed_of = 10'd535;
      8'd234: seed_of = 10'd534;
      8'd235: seed_of = 10'd533;
      8'd236: seed_of = 10'd532;
      8'd237: seed_of = 10'd531;
      8'd238: seed_of = 10'd530;
      8'd239: seed_of = 10'd529;
      8'd240: seed_of = 10'd527;
      8'd241: seed_of = 10'd526;
      8'd242: seed_of = 10'd525;
      8'd243: seed_of = 10'd524;
      8'd244: seed_of = 10'd523;
      8'd245: seed_of = 10'd522;
      8'd246: seed_of = 10'd521;
      8'd247: seed_of = 10'd520;
      8'd248: seed_of = 10'd519;
      8'd249: seed_of = 10'd518;
      8'd250: seed_of = 10'd517;
      8'd251: seed_of = 10'd516;
      8'd252: seed_of = 10'd515;
      8'd253: seed_of = 10'd514;
      8'd254: seed_of = 10'd513;
      8'd255: seed_of = 10'd512;
    endcase
  endfunction

  // Count leading zeros of both divisors
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      lead[k] = ZEROS_W'(COUNT_W - 1);
      for (int i = 0; i < COUNT_W; i++) begin
        if (divisor[k][i]) lead[k] = ZEROS_W'(COUNT_W - 1 - i);
      end
    end
  end

  // Normalize both divisors
  always_ff @(posedge clk) begin
    for (int k = 0; k < 2; k++) begin
      lead_q[k] <= lead[k];
      norm_q[k] <= divisor[k] << lead[k];
    end
  end

  // Look up both seeds
  always_ff @(posedge clk) begin
    for (int k = 0; k < 2; k++) begin
      seed_both_q[k] <= seed_of(norm_q[k][INDEX_LSB+:INDEX_W]);
    end
    lead_dly_q <= lead_q;
    norm_dly_q <= norm_q;
  end

  // Multiply both divisors by their seeds in halves, then keep the picked one. The pick
  // comes last because the headroom's sign reaches it with a wide fanout.
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      for (int i = 0; i < 2; i++) begin
        seed_both_part[k][i] = Y0_PART_W'(norm_dly_q[k][i*NORM_HALF_W+:NORM_HALF_W]) *
            Y0_PART_W'(seed_both_q[k]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < 2; i++) begin
      seed_part_q[i] <= seed_both_part[pick][i];
    end
  end

  // Take the seed's error
  assign seed_prod = (Y0_ONE + 1)'(seed_part_q[0]) + ((Y0_ONE + 1)'(seed_part_q[1]) << NORM_HALF_W);

  always_ff @(posedge clk) begin
    error0_q <= ERROR0_W'(((Y0_ONE + 1)'(1) << Y0_ONE) - seed_prod);
  end

  // Newton step to 20 fraction bits, as floor((seed x 2^33 + seed x error) / 2^23)
  assign step0 = $signed(
      {1'b0, seed_q[AT_PICK+1], Y0_ONE'(0)}
  ) + $signed(
      {1'b0, seed_q[AT_PICK+1]}
  ) * STEP0_W'(error0_q);

  always_ff @(posedge clk) begin
    y1_q <= Y1_W'(step0 >>> STEP0_SHIFT);
  end

  // Multiply the divisor by y1 in four parts
  always_ff @(posedge clk) begin
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        y1_part_q[i][j] <= Y1_PART_W'(norm_pick_q[AT_PICK+2][i*NORM_HALF_W+:NORM_HALF_W]) *
            Y1_PART_W'(y1_q[j*Y1_HALF_W+:Y1_HALF_W]);
      end
    end
  end

  // Take the error of y1
  always_comb begin
    y1_prod = '0;
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        y1_prod += (Y1_ONE + 1)'(y1_part_q[i][j]) << (i * NORM_HALF_W + j * Y1_HALF_W);
      end
    end
  end

  always_ff @(posedge clk) begin
    error1_q <= ERROR1_W'(((Y1_ONE + 1)'(1) << Y1_ONE) - y1_prod);
  end

  // Multiply y1 by its error in six parts
  always_ff @(posedge clk) begin
    for (int k = 0; k < ERROR1_PARTS; k++) begin
      for (int h = 0; h < 2; h++) begin
        fix_part_q[k][h] <= FIX_PART_W'(y1_dly_q[AT_PICK+4][h*Y1_HALF_W+:Y1_HALF_W]) *
            FIX_PART_W'(error1_q[k*ERROR1_PART_W+:ERROR1_PART_W]);
      end
    end
  end

  // Newton step to 34 fraction bits, as floor((y1 x 2^43 + y1 x error) / 2^29)
  always_comb begin
    step1 = STEP1_W'(y1_dly_q[AT_PICK+5]) << Y1_ONE;
    for (int k = 0; k < ERROR1_PARTS; k++) begin
      for (int h = 0; h < 2; h++) begin
        step1 += STEP1_W'(fix_part_q[k][h]) << (k * ERROR1_PART_W + h * Y1_HALF_W);
      end
    end
  end

  always_ff @(posedge clk) begin
    recip_q <= INV_W'(step1 >> STEP1_SHIFT);
  end

  // Carry the picked divisor, its seed, y1 and the leading zeros
  always_ff @(posedge clk) begin
    norm_pick_q[AT_PICK] <= norm_dly_q[pick];
    seed_q[AT_PICK] <= seed_both_q[pick];
    zeros_q[AT_PICK] <= lead_dly_q[pick];
    for (int s = AT_PICK + 1; s <= AT_PICK + 2; s++) begin
      norm_pick_q[s] <= norm_pick_q[s-1];
    end
    seed_q[AT_PICK+1]   <= seed_q[AT_PICK];
    y1_dly_q[AT_PICK+3] <= y1_q;
    for (int s = AT_PICK + 4; s <= AT_PICK + 5; s++) begin
      y1_dly_q[s] <= y1_dly_q[s-1];
    end
    for (int s = AT_PICK + 1; s <= STAGES; s++) begin
      zeros_q[s] <= zeros_q[s-1];
    end
  end

  assign recip = recip_q;
  assign zeros = zeros_q[STAGES];

endmodule
