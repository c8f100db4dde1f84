// AES-GCM for the reference model, through OpenSSL EVP
#include "al_crypto.h"

#include <openssl/evp.h>

#include <cstdio>
#include <cstdlib>

namespace al {
namespace {

constexpr int kNonceBytes = 12;
constexpr int kTagBytes = 16;

const EVP_CIPHER* gcm_cipher(int key_bytes) {
  return key_bytes == 32 ? EVP_aes_256_gcm() : EVP_aes_128_gcm();
}

void check(int ok, const char* what) {
  if (ok != 1) {
    std::fprintf(stderr, "al_crypto: %s failed\n", what);
    std::abort();
  }
}

}  // namespace

void gcm_seal(const uint8_t* key, int key_bytes, const uint8_t* nonce, const uint8_t* aad,
              size_t aad_length, const uint8_t* in, size_t length, uint8_t* out, uint8_t* tag) {
  EVP_CIPHER_CTX* ctx = EVP_CIPHER_CTX_new();
  int produced = 0;
  check(EVP_EncryptInit_ex(ctx, gcm_cipher(key_bytes), nullptr, nullptr, nullptr), "init");
  check(EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_SET_IVLEN, kNonceBytes, nullptr), "ivlen");
  check(EVP_EncryptInit_ex(ctx, nullptr, nullptr, key, nonce), "key");
  if (aad_length)
    check(EVP_EncryptUpdate(ctx, nullptr, &produced, aad, int(aad_length)), "aad");
  if (length) check(EVP_EncryptUpdate(ctx, out, &produced, in, int(length)), "update");
  check(EVP_EncryptFinal_ex(ctx, out + (length ? produced : 0), &produced), "final");
  check(EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_GET_TAG, kTagBytes, tag), "tag");
  EVP_CIPHER_CTX_free(ctx);
}

bool gcm_open(const uint8_t* key, int key_bytes, const uint8_t* nonce, const uint8_t* aad,
              size_t aad_length, const uint8_t* in, size_t length, uint8_t* out,
              const uint8_t* tag) {
  EVP_CIPHER_CTX* ctx = EVP_CIPHER_CTX_new();
  int produced = 0;
  uint8_t expected[kTagBytes];
  for (int i = 0; i < kTagBytes; ++i) expected[i] = tag[i];
  check(EVP_DecryptInit_ex(ctx, gcm_cipher(key_bytes), nullptr, nullptr, nullptr), "init");
  check(EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_SET_IVLEN, kNonceBytes, nullptr), "ivlen");
  check(EVP_DecryptInit_ex(ctx, nullptr, nullptr, key, nonce), "key");
  if (aad_length)
    check(EVP_DecryptUpdate(ctx, nullptr, &produced, aad, int(aad_length)), "aad");
  if (length) check(EVP_DecryptUpdate(ctx, out, &produced, in, int(length)), "update");
  check(EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_SET_TAG, kTagBytes, expected), "tag");
  uint8_t scratch[kTagBytes];
  const bool match = EVP_DecryptFinal_ex(ctx, scratch, &produced) > 0;
  EVP_CIPHER_CTX_free(ctx);
  return match;
}

}  // namespace al
