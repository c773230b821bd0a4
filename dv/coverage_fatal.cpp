// Coverage write on fatal exit

#include <cstdio>
#include <cstdlib>

#include "verilated.h"
#include "verilated_cov.h"

// A testbench that fails ends in $fatal, and the simulator's own handler
// exits without writing coverage. Coverage builds define VL_USER_FATAL and
// link this handler instead, so a failed test still contributes its points.
void vl_fatal(const char* filename, int linenum, const char* hier, const char* msg) {
    (void)hier;
    VerilatedContext* const contextp = Verilated::threadContextp();
    contextp->gotError(true);
    contextp->gotFinish(true);

    // Report the failure
    if (filename && filename[0]) {
        VL_PRINTF("%%Error: %s:%d: %s\n", filename, linenum, msg);
    } else {
        VL_PRINTF("%%Error: %s\n", msg);
    }
    Verilated::runFlushCallbacks();

    // Save the points reached so far
    contextp->coveragep()->write();
    VL_PRINTF("coverage: written after fatal error\n");
    Verilated::runFlushCallbacks();

    Verilated::runExitCallbacks();
    std::exit(1);
}
