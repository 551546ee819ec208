#define RESERVE 0
#define WAIT_OP mul a2, a2, s3
#include "bound_int_alu.S"
