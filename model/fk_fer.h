#ifndef FK_FER_H
#define FK_FER_H

#include "fk_core.h"

/* Eb/N0 points from start:step:stop or a list separated by commas or blanks, at most cap of
   them; the count, or -1 */
int fk_fer_points(const char *text, double *ebn0, int cap);

/* code table of a JSON file, with its field and layer tables; the code id, or -1 */
int fk_fer_code(const char *path, fk_field_t *field, fk_code_t *tables);

#endif
