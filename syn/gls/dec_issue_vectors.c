/* LDPC issue gate-level vectors */

#include <stdio.h>

#include "crz_ldpc_code.h"

/* Print the column, shift and last-of-layer flag of every edge in schedule order */
int main(void) {
  for (int e = 0; e < CRZ_LDPC_EDGES; e++) {
    int last = (e == CRZ_LDPC_EDGES - 1) || (crz_ldpc_edge_row[e + 1] != crz_ldpc_edge_row[e]);
    printf("%d %d %d\n", crz_ldpc_edge_col[e], crz_ldpc_edge_shift[e], last);
  }
  return 0;
}
