#include "verilated.h"
#include "verilated_cov.h"

// A failing run leaves through exit() from $fatal, an assertion or a final
// block, which skips the coverage write at the end of the generated main.
// The link wraps exit so that the run writes its coverage first. The
// generated main asks for points per instance only just before its own
// write, so the wrapper asks for them too, as the flow builds with
// --coverage-per-instance.
extern "C" [[noreturn]] void __real_exit(int status);

extern "C" [[noreturn]] void __wrap_exit(int status) {
    Verilated::threadContextp()->coveragep()->forcePerInstance(true);
    Verilated::threadContextp()->coveragep()->write();
    __real_exit(status);
}
