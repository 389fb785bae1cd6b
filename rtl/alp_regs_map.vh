// APB register map

`ifndef ALP_REGS_MAP_VH
`define ALP_REGS_MAP_VH

`define ALP_A_ID            12'h000
`define ALP_A_BUILD         12'h004
`define ALP_A_CTRL          12'h010
`define ALP_A_TX_CTRL       12'h014
`define ALP_A_TX_PATTERN    12'h018
`define ALP_A_TX_SHAPE      12'h01C
`define ALP_A_T_QUIET       12'h040
`define ALP_A_T_W1          12'h044
`define ALP_A_T_W2          12'h048
`define ALP_A_T_W2SUB       12'h04C
`define ALP_A_T_W3          12'h050
`define ALP_A_T_W4          12'h054
`define ALP_A_T_READY       12'h058
`define ALP_A_SEQ_THRESH    12'h060
`define ALP_A_MSE_THRESH    12'h064
`define ALP_A_ENERGY_THRESH 12'h068
`define ALP_A_SNR_REQ       12'h06C
`define ALP_A_AGC           12'h070
`define ALP_A_FFE_INIT      12'h074
`define ALP_A_CANC          12'h078
`define ALP_A_FINE_INIT     12'h07C
`define ALP_A_GEAR0         12'h080
`define ALP_A_GEAR_T0       12'h090
`define ALP_A_GEAR_CTRL     12'h09C
`define ALP_A_FORCE         12'h0A0
`define ALP_A_CLIP_THRESH   12'h0A4
`define ALP_A_ACQ_CTRL      12'h0A8
`define ALP_A_ACQ_THRESH    12'h0AC
`define ALP_A_T_ACQ         12'h0B0
`define ALP_A_GEAR_KO       12'h0B4
`define ALP_A_FFE_PRESET    12'h0B8
`define ALP_A_LIVE_PGA      12'h0C0
`define ALP_A_LIVE_PHASE    12'h0C4
`define ALP_A_LIVE_FINE_AB  12'h0C8
`define ALP_A_LIVE_FINE_CD  12'h0CC
`define ALP_A_LIVE_FREQ     12'h0D0
`define ALP_A_LIVE_FAR_AB   12'h0D4
`define ALP_A_LIVE_FAR_CD   12'h0D8
`define ALP_A_HELD_PGA      12'h0E0
`define ALP_A_HELD_PHASE    12'h0E4
`define ALP_A_HELD_FINE_AB  12'h0E8
`define ALP_A_HELD_FINE_CD  12'h0EC
`define ALP_A_HELD_FREQ     12'h0F0
`define ALP_A_HELD_VALID    12'h0F4
`define ALP_A_STATUS        12'h100
`define ALP_A_PAIR_STATUS   12'h104
`define ALP_A_MSE_AB        12'h108
`define ALP_A_MSE_CD        12'h10C
`define ALP_A_SNR           12'h110
`define ALP_A_SNR_MARGIN    12'h114
`define ALP_A_ACQ_STATUS    12'h118
`define ALP_A_CLIP_A        12'h120
`define ALP_A_ILLEGAL       12'h130
`define ALP_A_SAT_STATUS    12'h134
`define ALP_A_IRQ_STATUS    12'h140
`define ALP_A_IRQ_ENABLE    12'h144
`define ALP_A_COEF_CMD      12'h180
`define ALP_A_COEF_STATUS   12'h184
`define ALP_A_COEF_ADDR     12'h188
`define ALP_A_COEF_DATA     12'h18C
`define ALP_A_BANK_VALID    12'h190
`define ALP_A_DIAG_CTRL     12'h1C0
`define ALP_A_DIAG_THRESH   12'h1C4
`define ALP_A_DIAG_RESULT   12'h1C8

`endif
