// ring radii and thresholds of the radius-directed error, output LSB squared

localparam [20:0] RING_QPSK = 21'd524288;

localparam [20:0] RING16_0 = 21'd131072;
localparam [20:0] RING16_1 = 21'd655360;
localparam [20:0] RING16_2 = 21'd1179648;
localparam [23:0] THR16_0 = 24'd343151;
localparam [23:0] THR16_1 = 24'd898381;

localparam [20:0] RING64_0 = 21'd32768;
localparam [20:0] RING64_1 = 21'd163840;
localparam [20:0] RING64_2 = 21'd294912;
localparam [20:0] RING64_3 = 21'd425984;
localparam [20:0] RING64_4 = 21'd557056;
localparam [20:0] RING64_5 = 21'd819200;
localparam [20:0] RING64_6 = 21'd950272;
localparam [20:0] RING64_7 = 21'd1212416;
localparam [20:0] RING64_8 = 21'd1605632;
localparam [23:0] THR64_0 = 24'd85788;
localparam [23:0] THR64_1 = 24'd224596;
localparam [23:0] THR64_2 = 24'd357445;
localparam [23:0] THR64_3 = 24'd489326;
localparam [23:0] THR64_4 = 24'd681829;
localparam [23:0] THR64_5 = 24'd883521;
localparam [23:0] THR64_6 = 24'd1077358;
localparam [23:0] THR64_7 = 24'd1402132;
