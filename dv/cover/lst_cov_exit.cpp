#include "verilated.h"
#include "verilated_cov.h"

// A failing run leaves through exit() from $fatal, an assertion or a final
// block, which skips the coverage write at the end of the generated main.
// The link wraps exit so that the run writes its coverage first.
extern "C" [[noreturn]] void __real_exit(int status);

extern "C" [[noreturn]] void __wrap_exit(int status) {
    Verilated::threadContextp()->coveragep()->write();
    __real_exit(status);
}
