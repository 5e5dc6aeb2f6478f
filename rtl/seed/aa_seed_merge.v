// Top-three merge of two ranked lists
module aa_seed_merge #(
    parameter integer KEY_W = 25
) (
    input  wire [3*KEY_W-1:0] a_list,
    input  wire [3*KEY_W-1:0] b_list,
    output wire [3*KEY_W-1:0] m_list
);

  wire [KEY_W-1:0] a0;
  wire [KEY_W-1:0] a1;
  wire [KEY_W-1:0] a2;
  wire [KEY_W-1:0] b0;
  wire [KEY_W-1:0] b1;
  wire [KEY_W-1:0] b2;

  // List a wins ties, so every key gets a distinct slot
  wire ge00;
  wire ge01;
  wire ge02;
  wire ge10;
  wire ge11;
  wire ge20;

  wire [KEY_W-1:0] slot0;
  wire [KEY_W-1:0] slot1;
  wire [KEY_W-1:0] slot2;

  assign a0 = a_list[KEY_W-1:0];
  assign a1 = a_list[2*KEY_W-1:KEY_W];
  assign a2 = a_list[3*KEY_W-1:2*KEY_W];
  assign b0 = b_list[KEY_W-1:0];
  assign b1 = b_list[2*KEY_W-1:KEY_W];
  assign b2 = b_list[3*KEY_W-1:2*KEY_W];

  // Compare the pairs that can reach the top three
  assign ge00 = (a0 >= b0);
  assign ge01 = (a0 >= b1);
  assign ge02 = (a0 >= b2);
  assign ge10 = (a1 >= b0);
  assign ge11 = (a1 >= b1);
  assign ge20 = (a2 >= b0);

  // Select the entry whose merged position is the slot
  assign slot0 = ({KEY_W{ge00}} & a0) | ({KEY_W{~ge00}} & b0);

  assign slot1 = ({KEY_W{~ge00 & ge01}} & a0) |
                 ({KEY_W{ge10}} & a1) |
                 ({KEY_W{ge00 & ~ge10}} & b0) |
                 ({KEY_W{~ge01}} & b1);

  assign slot2 = ({KEY_W{~ge01 & ge02}} & a0) |
                 ({KEY_W{~ge10 & ge11}} & a1) |
                 ({KEY_W{ge20}} & a2) |
                 ({KEY_W{ge10 & ~ge20}} & b0) |
                 ({KEY_W{ge01 & ~ge11}} & b1) |
                 ({KEY_W{~ge02}} & b2);

  assign m_list = {slot2, slot1, slot0};

endmodule
