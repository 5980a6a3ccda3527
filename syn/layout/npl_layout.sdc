# the constraints of the design laid out, as synthesis read them
source $::env(NPL_SDC)
