// Murter-COT bound checkers
//
// Read this list with -F after rtl/mrt.f; paths count from this folder. The
// checker modules come first and the bind file last.

// Checker modules (mrt_*_checker.sv) go here

// Binds
mrt_bind.sv
