// the pass model and the waveform it uses, built into the unit testbench
#include "../../model/lgn_pass_model.cc"
#include "../../model/lgn_waveform.cc"
