// ASAP7 sequential cells for Verilator

// The platform models build these cells from sequential UDP tables and from
// the delayed signals of their timing checks, neither of which Verilator
// simulates. These models keep the same ports and function.

module DFFHQNx1_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output reg QN;
  input D, CLK;

  always @(posedge CLK) QN <= ~D;

endmodule

module DFFLQNx1_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output reg QN;
  input D, CLK;

  always @(negedge CLK) QN <= ~D;

endmodule

module DFFHQNx2_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output reg QN;
  input D, CLK;

  always @(posedge CLK) QN <= ~D;

endmodule

module DFFLQNx2_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output reg QN;
  input D, CLK;

  always @(negedge CLK) QN <= ~D;

endmodule

module DFFHQNx3_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output reg QN;
  input D, CLK;

  always @(posedge CLK) QN <= ~D;

endmodule

module DFFLQNx3_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output reg QN;
  input D, CLK;

  always @(negedge CLK) QN <= ~D;

endmodule

module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D, CLK;

  always @(posedge CLK) Q <= D;

endmodule

module DFFLQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D, CLK;

  always @(negedge CLK) Q <= D;

endmodule

module DFFASRHQNx1_ASAP7_75t_R (
    QN,
    D,
    RESETN,
    SETN,
    CLK
);
  output reg QN;
  input D, RESETN, SETN, CLK;

  // Let set win over clear, as the platform model does
  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;
  end

endmodule

module DHLx1_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D, CLK;

  always @(*) begin
    if (CLK) Q = D;
  end

endmodule

module DLLx1_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D, CLK;

  always @(*) begin
    if (!CLK) Q = D;
  end

endmodule

module DHLx2_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D, CLK;

  always @(*) begin
    if (CLK) Q = D;
  end

endmodule

module DLLx2_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D, CLK;

  always @(*) begin
    if (!CLK) Q = D;
  end

endmodule

module DHLx3_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D, CLK;

  always @(*) begin
    if (CLK) Q = D;
  end

endmodule

module DLLx3_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D, CLK;

  always @(*) begin
    if (!CLK) Q = D;
  end

endmodule

module ICGx1_ASAP7_75t_R (
    GCLK,
    ENA,
    SE,
    CLK
);
  output GCLK;
  input ENA, SE, CLK;
  reg enable;

  always @(*) begin
    if (!CLK) enable = ENA | SE;
  end

  assign GCLK = CLK & enable;

endmodule

module ICGx2_ASAP7_75t_R (
    GCLK,
    ENA,
    SE,
    CLK
);
  output GCLK;
  input ENA, SE, CLK;
  reg enable;

  always @(*) begin
    if (!CLK) enable = ENA | SE;
  end

  assign GCLK = CLK & enable;

endmodule

module ICGx2p67DC_ASAP7_75t_R (
    GCLK,
    ENA,
    SE,
    CLK
);
  output GCLK;
  input ENA, SE, CLK;
  reg enable;

  always @(*) begin
    if (!CLK) enable = ENA | SE;
  end

  assign GCLK = CLK & enable;

endmodule

module ICGx3_ASAP7_75t_R (
    GCLK,
    ENA,
    SE,
    CLK
);
  output GCLK;
  input ENA, SE, CLK;
  reg enable;

  always @(*) begin
    if (!CLK) enable = ENA | SE;
  end

  assign GCLK = CLK & enable;

endmodule

module ICGx4DC_ASAP7_75t_R (
    GCLK,
    ENA,
    SE,
    CLK
);
  output GCLK;
  input ENA, SE, CLK;
  reg enable;

  always @(*) begin
    if (!CLK) enable = ENA | SE;
  end

  assign GCLK = CLK & enable;

endmodule

module ICGx4_ASAP7_75t_R (
    GCLK,
    ENA,
    SE,
    CLK
);
  output GCLK;
  input ENA, SE, CLK;
  reg enable;

  always @(*) begin
    if (!CLK) enable = ENA | SE;
  end

  assign GCLK = CLK & enable;

endmodule

module ICGx5_ASAP7_75t_R (
    GCLK,
    ENA,
    SE,
    CLK
);
  output GCLK;
  input ENA, SE, CLK;
  reg enable;

  always @(*) begin
    if (!CLK) enable = ENA | SE;
  end

  assign GCLK = CLK & enable;

endmodule

module ICGx5p33DC_ASAP7_75t_R (
    GCLK,
    ENA,
    SE,
    CLK
);
  output GCLK;
  input ENA, SE, CLK;
  reg enable;

  always @(*) begin
    if (!CLK) enable = ENA | SE;
  end

  assign GCLK = CLK & enable;

endmodule

module ICGx6p67DC_ASAP7_75t_R (
    GCLK,
    ENA,
    SE,
    CLK
);
  output GCLK;
  input ENA, SE, CLK;
  reg enable;

  always @(*) begin
    if (!CLK) enable = ENA | SE;
  end

  assign GCLK = CLK & enable;

endmodule

module ICGx8DC_ASAP7_75t_R (
    GCLK,
    ENA,
    SE,
    CLK
);
  output GCLK;
  input ENA, SE, CLK;
  reg enable;

  always @(*) begin
    if (!CLK) enable = ENA | SE;
  end

  assign GCLK = CLK & enable;

endmodule
