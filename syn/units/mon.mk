# mon is bound by its pins: 2,532 ports need a die perimeter of about 243 um, which
# its cells alone would not give at the common utilization
export CORE_UTILIZATION = 20
