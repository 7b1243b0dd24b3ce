/* Frame slip correction, floating-point twin */
#ifndef MSL_MODEL_FLOAT_FRAME_H
#define MSL_MODEL_FLOAT_FRAME_H

#ifdef __cplusplus
extern "C" {
#endif

typedef struct msl_frame_float msl_frame_float_t;
msl_frame_float_t *msl_frame_float_create(int p);
void msl_frame_float_destroy(msl_frame_float_t *model);

/* Takes one block per call and returns 1 with the block of the call before, corrected, in
   x_out, y_out and tag_out. Returns 0 on the first call. */
int msl_frame_float_block(msl_frame_float_t *model, int tag, const double *x, const double *y,
                          double *x_out, double *y_out, int *tag_out);

#ifdef __cplusplus
}
#endif

#endif
