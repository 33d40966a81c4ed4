module il_eg_find_template #(
    parameter int unsigned WIDTH = 17
) (
    input  logic [      3:0][3:0][WIDTH-1:0] quiet,
    input  logic [      1:0][1:0][WIDTH-1:0] electron,
    output logic [WIDTH-1:0]                 fire,
    output logic [WIDTH-1:0]                 electron_b1
);

  // one template per bit, rows A to D are index 0 to 3, columns 0 to 3
  logic [WIDTH-1:0] qa0, qa1, qa2, qa3;
  logic [WIDTH-1:0] qb0, qb1, qb2, qb3;
  logic [WIDTH-1:0] qc0, qc1, qc2, qc3;
  logic [WIDTH-1:0] qd0, qd1, qd2, qd3;
  logic [WIDTH-1:0] eb1, eb2, ec1, ec2;
  logic [WIDTH-1:0] corner1, corner2, corner3, corner4;
  logic [WIDTH-1:0] defer;
  logic [WIDTH-1:0] non_electron;

  assign {qa3, qa2, qa1, qa0} = quiet[0];
  assign {qb3, qb2, qb1, qb0} = quiet[1];
  assign {qc3, qc2, qc1, qc0} = quiet[2];
  assign {qd3, qd2, qd1, qd0} = quiet[3];
  assign {eb2, eb1} = electron[0];
  assign {ec2, ec1} = electron[1];

  // Isolated Electron Pattern Logic, section 4.2, figure 7, with BOTTOM and RIGHT held at 0
  assign corner1 = (qa0 & qa1 & qb0) | (~eb1 & qa1 & qb0) | (~eb1 & qa1 & ~ec1) |
      (~eb1 & qb0 & ~eb2) | (~eb1 & ~eb2 & ~ec1);
  assign corner2 = (qd0 & qd1 & qc0) | (~ec1 & qd1 & qc0) | (~ec1 & qd1 & ~eb1) |
      (~ec1 & qc0 & ~ec2) | (~ec1 & ~ec2 & ~eb1);
  assign corner3 = (qd3 & qd2 & qc3) | (~ec2 & qd2 & qc3) | (~ec2 & qd2 & ~eb2) |
      (~ec2 & qc3 & ~ec1) | (~ec2 & ~ec1 & ~eb2);
  assign corner4 = (qa3 & qa2 & qb3) | (~eb2 & qa2 & qb3) | (~eb2 & qa2 & ~ec2) |
      (~eb2 & qb3 & ~eb1) | (~eb2 & ~eb1 & ~ec2);
  assign defer = (qb1 & qc1) | (qb1 & qb2);
  assign non_electron = (~eb1 & ~qb1) | (~eb2 & ~qb2) | (~ec1 & ~qc1) | (~ec2 & ~qc2);

  assign fire = corner1 & corner2 & corner3 & corner4 & ~defer & ~non_electron;
  assign electron_b1 = eb1;

endmodule
