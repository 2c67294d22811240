// =============================================================================
// main.rs : NoteCommit and MerkleCRH vectors from sapling-crypto
// =============================================================================
//
// Reads one request a line on standard input and prints the vector line of
// dv/tests/cases/pedersen_sapling.txt or pedersen_random.txt for it:
//   note <d, 11 bytes> <pk_d, 32 bytes> <v, decimal> <rcm, 32 bytes>
//   merkle <level, 0 to 62> <left, 32 bytes> <right, 32 bytes>
//   hash <label> <N> <c> <r, 32 bytes> <message, ceil(N/8) bytes>
// Byte strings are hex, byte 0 first. A hash request takes the first six
// message bits as the crate's personalization, so it needs N >= 6 and at
// most six segments.

use std::io::{self, BufRead, Write};

use ff::PrimeField;
use group::{Curve, GroupEncoding};
use sapling_crypto::constants::{NOTE_COMMITMENT_RANDOMNESS_GENERATOR, PEDERSEN_HASH_GENERATORS};
use sapling_crypto::pedersen_hash::{pedersen_hash, Personalization};
use sapling_crypto::value::NoteValue;
use sapling_crypto::{merkle_hash, Diversifier, Note, PaymentAddress, Rseed};

const MAX_BASES: usize = 8;
const SEGMENT_BITS: usize = 189;
const MERKLE_HASH_BITS: usize = 255;
const ID_R: u32 = 8;
const ID_NONE: u32 = 255;

// -----------------------------------------------------------------------------
// Text helpers
// -----------------------------------------------------------------------------

fn parse_hex(text: &str) -> Vec<u8> {
    assert!(text.len().is_multiple_of(2), "odd hex length: {text}");
    (0..text.len())
        .step_by(2)
        .map(|i| u8::from_str_radix(&text[i..i + 2], 16).expect("hex digit"))
        .collect()
}

fn parse_array<const N: usize>(text: &str) -> [u8; N] {
    parse_hex(text).try_into().expect("byte count")
}

fn hex(bytes: &[u8]) -> String {
    bytes.iter().map(|b| format!("{b:02x}")).collect()
}

// A little-endian 32-byte value printed as a number, most significant first
fn number(bytes: &[u8; 32]) -> String {
    bytes.iter().rev().map(|b| format!("{b:02x}")).collect()
}

fn byte_bits(bytes: &[u8]) -> Vec<bool> {
    bytes
        .iter()
        .flat_map(|b| (0..8).map(move |k| (b >> k) & 1 == 1))
        .collect()
}

fn pack(bits: &[bool]) -> Vec<u8> {
    let mut bytes = vec![0u8; bits.len().div_ceil(8)];
    for (k, bit) in bits.iter().enumerate() {
        if *bit {
            bytes[k / 8] |= 1 << (k % 8);
        }
    }
    bytes
}

fn affine_u(point: &jubjub::SubgroupPoint) -> [u8; 32] {
    jubjub::ExtendedPoint::from(*point)
        .to_affine()
        .get_u()
        .to_repr()
}

// -----------------------------------------------------------------------------
// Vector line
// -----------------------------------------------------------------------------

fn vector_line(
    label: &str,
    length: usize,
    message: &[u8],
    rcm: Option<[u8; 32]>,
    point: &jubjub::SubgroupPoint,
) -> String {
    let segments = length.div_ceil(SEGMENT_BITS);
    let commit = usize::from(rcm.is_some());
    let bases = segments + commit;
    assert!(bases <= MAX_BASES && segments <= PEDERSEN_HASH_GENERATORS.len());

    let mut ids = [ID_NONE; MAX_BASES];
    let mut encodings = [[0u8; 32]; MAX_BASES];
    for (i, generator) in PEDERSEN_HASH_GENERATORS.iter().take(segments).enumerate() {
        ids[i] = i as u32;
        encodings[i] = generator.to_bytes();
    }
    if commit == 1 {
        ids[segments] = ID_R;
        encodings[segments] = NOTE_COMMITMENT_RANDOMNESS_GENERATOR.to_bytes();
    }

    let mut fields = vec![
        label.to_string(),
        "1".to_string(),
        length.to_string(),
        segments.to_string(),
        commit.to_string(),
        number(&rcm.unwrap_or([0u8; 32])),
        hex(message),
        hex(&point.to_bytes()),
        number(&affine_u(point)),
    ];
    fields.extend(ids.iter().map(|id| id.to_string()));
    fields.extend(encodings.iter().map(|encoding| hex(encoding)));
    fields.join(" ")
}

// -----------------------------------------------------------------------------
// NoteCommit
// -----------------------------------------------------------------------------

fn note_commit(d: [u8; 11], pk_d: [u8; 32], value: u64, rcm_bytes: [u8; 32]) -> String {
    let rcm = Option::<jubjub::Fr>::from(jubjub::Fr::from_repr(rcm_bytes)).expect("rcm below l");
    let g_d = Diversifier(d).g_d().expect("valid diversifier").to_bytes();

    let mut data = byte_bits(&value.to_le_bytes());
    data.extend(byte_bits(&g_d));
    data.extend(byte_bits(&pk_d));
    let point = pedersen_hash(Personalization::NoteCommitment, data.iter().copied())
        + NOTE_COMMITMENT_RANDOMNESS_GENERATOR * rcm;

    // The note path of the crate must give the same u
    let mut address = [0u8; 43];
    address[..11].copy_from_slice(&d);
    address[11..].copy_from_slice(&pk_d);
    let recipient = PaymentAddress::from_bytes(&address).expect("valid address");
    let note = Note::from_parts(
        recipient,
        NoteValue::from_raw(value),
        Rseed::BeforeZip212(rcm),
    );
    assert_eq!(note.cmu().to_bytes(), affine_u(&point), "cmu disagrees");

    let mut bits = Personalization::NoteCommitment.get_bits();
    bits.extend(data);
    vector_line("note", bits.len(), &pack(&bits), Some(rcm_bytes), &point)
}

// -----------------------------------------------------------------------------
// MerkleCRH
// -----------------------------------------------------------------------------

fn merkle(level: usize, left: [u8; 32], right: [u8; 32]) -> String {
    let mut data: Vec<bool> = byte_bits(&left)
        .into_iter()
        .take(MERKLE_HASH_BITS)
        .collect();
    data.extend(byte_bits(&right).into_iter().take(MERKLE_HASH_BITS));
    let point = pedersen_hash(Personalization::MerkleTree(level), data.iter().copied());
    assert_eq!(
        merkle_hash(level, &left, &right),
        affine_u(&point),
        "merkle_hash disagrees"
    );

    let mut bits = Personalization::MerkleTree(level).get_bits();
    bits.extend(data);
    vector_line("merkle", bits.len(), &pack(&bits), None, &point)
}

// -----------------------------------------------------------------------------
// Any message of six bits or more
// -----------------------------------------------------------------------------

fn personalization(bits: &[bool]) -> Personalization {
    let value = bits
        .iter()
        .take(6)
        .enumerate()
        .fold(0usize, |sum, (k, bit)| sum | (usize::from(*bit) << k));
    let person = if value == 63 {
        Personalization::NoteCommitment
    } else {
        Personalization::MerkleTree(value)
    };
    assert_eq!(person.get_bits(), bits[..6].to_vec());
    person
}

fn hash(label: &str, length: usize, commit: bool, r_bytes: [u8; 32], message: &[u8]) -> String {
    assert!(length >= 6 && message.len() == length.div_ceil(8));
    let bits: Vec<bool> = byte_bits(message).into_iter().take(length).collect();
    let mut point = pedersen_hash(personalization(&bits), bits[6..].iter().copied());
    let mut rcm = None;
    if commit {
        let r = Option::<jubjub::Fr>::from(jubjub::Fr::from_repr(r_bytes)).expect("r below l");
        point += NOTE_COMMITMENT_RANDOMNESS_GENERATOR * r;
        rcm = Some(r_bytes);
    }
    vector_line(label, length, message, rcm, &point)
}

fn main() {
    let stdin = io::stdin();
    let mut out = io::stdout().lock();
    for line in stdin.lock().lines() {
        let line = line.expect("read");
        let words: Vec<&str> = line.split_whitespace().collect();
        let text = match words.as_slice() {
            [] => continue,
            ["note", d, pk_d, value, rcm] => note_commit(
                parse_array(d),
                parse_array(pk_d),
                value.parse().expect("value"),
                parse_array(rcm),
            ),
            ["merkle", level, left, right] => merkle(
                level.parse().expect("level"),
                parse_array(left),
                parse_array(right),
            ),
            ["hash", label, length, commit, r, message] => hash(
                label,
                length.parse().expect("length"),
                *commit == "1",
                parse_array(r),
                &parse_hex(message),
            ),
            _ => panic!("bad request: {line}"),
        };
        writeln!(out, "{text}").expect("write");
    }
}
