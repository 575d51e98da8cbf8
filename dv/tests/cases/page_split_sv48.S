#define PAGING_SV48 1
#include "page_split.inc"
