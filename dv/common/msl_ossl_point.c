// Point multiplication by any point of a curve, for ECDH and the verify corner cases

#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/obj_mac.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define MSL_OK 0
#define MSL_ZERO 1
#define MSL_ERROR -1
#define MSL_NOT_ON_CURVE -2
#define MSL_MAX_BYTES 1024

static const int msl_point_nids[] = {NID_X9_62_prime256v1, NID_secp384r1, NID_secp521r1};

static BIGNUM *msl_point_get_bn(const svOpenArrayHandle h) {
  int len = svSize(h, 1);
  unsigned char buf[MSL_MAX_BYTES];
  if (len <= 0 || len > MSL_MAX_BYTES) return NULL;
  for (int i = 0; i < len; i++) buf[i] = *(unsigned char *)svGetArrElemPtr1(h, svLow(h, 1) + i);
  return BN_bin2bn(buf, len, NULL);
}

static int msl_point_put_bn(const BIGNUM *bn, const svOpenArrayHandle h) {
  int len = svSize(h, 1);
  unsigned char buf[MSL_MAX_BYTES];
  if (len <= 0 || len > MSL_MAX_BYTES || BN_bn2binpad(bn, buf, len) != len) return MSL_ERROR;
  for (int i = 0; i < len; i++) *(unsigned char *)svGetArrElemPtr1(h, svLow(h, 1) + i) = buf[i];
  return MSL_OK;
}

static void msl_point_clear(const svOpenArrayHandle h) {
  int len = svSize(h, 1);
  for (int i = 0; i < len; i++) *(unsigned char *)svGetArrElemPtr1(h, svLow(h, 1) + i) = 0;
}

// (rx, ry) = d*(px, py). MSL_NOT_ON_CURVE when a coordinate is not below p or
// the point is not on the curve, MSL_ZERO when the product is at infinity.
int msl_ec_point_mul(int curve_code, const svOpenArrayHandle d, const svOpenArrayHandle px,
                     const svOpenArrayHandle py, const svOpenArrayHandle rx,
                     const svOpenArrayHandle ry) {
  int status = MSL_ERROR;
  EC_GROUP *group = NULL;
  BN_CTX *ctx = BN_CTX_new();
  BIGNUM *scalar = msl_point_get_bn(d);
  BIGNUM *x = msl_point_get_bn(px);
  BIGNUM *y = msl_point_get_bn(py);
  BIGNUM *prime = BN_new();
  BIGNUM *out_x = BN_new();
  BIGNUM *out_y = BN_new();
  EC_POINT *point = NULL;
  EC_POINT *product = NULL;

  msl_point_clear(rx);
  msl_point_clear(ry);
  if (curve_code < 0 || curve_code > 2) goto done;
  group = EC_GROUP_new_by_curve_name(msl_point_nids[curve_code]);
  if (group == NULL || ctx == NULL || scalar == NULL || x == NULL || y == NULL ||
      prime == NULL || out_x == NULL || out_y == NULL)
    goto done;
  point = EC_POINT_new(group);
  product = EC_POINT_new(group);
  if (point == NULL || product == NULL) goto done;
  if (!EC_GROUP_get_curve(group, prime, NULL, NULL, ctx)) goto done;
  if (BN_cmp(x, prime) >= 0 || BN_cmp(y, prime) >= 0 ||
      !EC_POINT_set_affine_coordinates(group, point, x, y, ctx) ||
      EC_POINT_is_on_curve(group, point, ctx) != 1) {
    status = MSL_NOT_ON_CURVE;
    goto done;
  }
  if (!EC_POINT_mul(group, product, NULL, point, scalar, ctx)) goto done;
  if (EC_POINT_is_at_infinity(group, product)) {
    status = MSL_ZERO;
    goto done;
  }
  if (!EC_POINT_get_affine_coordinates(group, product, out_x, out_y, ctx)) goto done;
  if (msl_point_put_bn(out_x, rx) != MSL_OK || msl_point_put_bn(out_y, ry) != MSL_OK) goto done;
  status = MSL_OK;

done:
  EC_POINT_free(point);
  EC_POINT_free(product);
  BN_free(scalar);
  BN_free(x);
  BN_free(y);
  BN_free(prime);
  BN_free(out_x);
  BN_free(out_y);
  EC_GROUP_free(group);
  BN_CTX_free(ctx);
  return status;
}

#ifdef __cplusplus
}
#endif
