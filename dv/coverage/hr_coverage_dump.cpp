// Coverage dump at the end of simulation

#include <verilated.h>
#include <verilated_cov.h>

// Write coverage.dat into the folder of the run
// Nothing is printed, because the PASS line must stay the last line of the log.
extern "C" void hr_coverage_write() { Verilated::threadContextp()->coveragep()->write(); }
