// ring radii and thresholds of the radius-directed error, output LSB squared

localparam [20:0] RING_QPSK = 21'd524288;

localparam [23:0] THR16_0 = 24'd343151;
localparam [23:0] THR16_1 = 24'd898381;

// 16qam targets sit three quarters of the way from the ring towards the cma radius
localparam [20:0] TARGET16_0 = 21'd681574;
localparam [20:0] TARGET16_1 = 21'd812646;
localparam [20:0] TARGET16_2 = 21'd943718;
localparam [23:0] CUT16 = 24'd1409024;
localparam signed [15:0] PULL16 = -16'sd256;

localparam [23:0] THR64_0 = 24'd85788;
localparam [23:0] THR64_1 = 24'd224596;
localparam [23:0] THR64_2 = 24'd357445;
localparam [23:0] THR64_3 = 24'd489326;
localparam [23:0] THR64_4 = 24'd681829;
localparam [23:0] THR64_5 = 24'd883521;
localparam [23:0] THR64_6 = 24'd1077358;
localparam [23:0] THR64_7 = 24'd1402132;

// 64qam targets sit a fifth of the way from the ring towards the cma radius
localparam [20:0] TARGET64_0 = 21'd216269;
localparam [20:0] TARGET64_1 = 21'd321126;
localparam [20:0] TARGET64_2 = 21'd425984;
localparam [20:0] TARGET64_3 = 21'd530842;
localparam [20:0] TARGET64_4 = 21'd635699;
localparam [20:0] TARGET64_5 = 21'd845414;
localparam [20:0] TARGET64_6 = 21'd950272;
localparam [20:0] TARGET64_7 = 21'd1159987;
localparam [20:0] TARGET64_8 = 21'd1474560;
localparam [23:0] CUT64 = 24'd1736704;
