#define FETCH_ERROR_UPPER 1
#include "fetch_error.inc"
