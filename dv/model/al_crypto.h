// AES-GCM for the reference model, through OpenSSL EVP
#pragma once

#include <cstddef>
#include <cstdint>

namespace al {

// Encrypts len bytes of in into out and writes the 16-byte tag
void gcm_seal(const uint8_t* key, int key_bytes, const uint8_t* nonce, const uint8_t* aad,
              size_t aad_length, const uint8_t* in, size_t length, uint8_t* out, uint8_t* tag);

// Decrypts len bytes of in into out, true when the tag matches
bool gcm_open(const uint8_t* key, int key_bytes, const uint8_t* nonce, const uint8_t* aad,
              size_t aad_length, const uint8_t* in, size_t length, uint8_t* out,
              const uint8_t* tag);

}  // namespace al
