// Simulation list: the macro models, then the design
-f ${TDR_ROOT}/rtl/tdr.f
