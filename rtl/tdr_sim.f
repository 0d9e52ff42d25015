// Simulation list: the macro models, then the design
${TDR_ROOT}/dv/models/tdr_fakeram_model.sv
${TDR_ROOT}/dv/models/fakeram7_64x21.sv
${TDR_ROOT}/dv/models/fakeram7_64x25.sv
${TDR_ROOT}/dv/models/fakeram7_64x28.sv
${TDR_ROOT}/dv/models/fakeram7_64x256.sv
${TDR_ROOT}/dv/models/fakeram7_128x64.sv
${TDR_ROOT}/dv/models/fakeram7_256x32.sv
${TDR_ROOT}/dv/models/fakeram7_256x34.sv
${TDR_ROOT}/dv/models/fakeram7_256x256.sv
${TDR_ROOT}/dv/models/fakeram7_2048x39.sv
-f ${TDR_ROOT}/rtl/tdr.f
