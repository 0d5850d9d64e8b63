#include "verilated.h"
#include "verilated_cov.h"

extern "C" void igz_coverage_zero() { Verilated::threadContextp()->coveragep()->zero(); }
