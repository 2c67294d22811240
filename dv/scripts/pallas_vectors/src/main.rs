// =============================================================================
// main.rs : Pallas vectors from pasta_curves
// =============================================================================
//
// Reads one request a line on standard input and prints the record of
// dv/tests/cases/pallas_vectors.txt for it:
//   const                  the constants that the crate can give
//   decode <enc>           a valid or an invalid record
//   add <encP> <encQ>      an add record
//   mul <k> <encP>         a mul record, k a 256-bit number
//   reduce <x>             a reduce record, x a 512-bit number
// Encodings are 32 bytes in hex, byte 0 first. Numbers are hex, most
// significant first.

use std::io::{self, BufRead, Write};

use ff::{Field, FromUniformBytes, PrimeField};
use group::CurveAffine as _;
use group::{Curve, Group, GroupEncoding};
use pasta_curves::arithmetic::CurveAffine;
use pasta_curves::pallas;

const WINDOW_BITS: u32 = 4;
const WINDOW_ROOTS: u64 = 16;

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

// A number, most significant digit first, as N little-endian bytes
fn parse_number<const N: usize>(text: &str) -> [u8; N] {
    let mut bytes: [u8; N] = parse_array(text);
    bytes.reverse();
    bytes
}

fn hex(bytes: &[u8]) -> String {
    bytes.iter().map(|b| format!("{b:02x}")).collect()
}

fn number(bytes: &[u8]) -> String {
    bytes.iter().rev().map(|b| format!("{b:02x}")).collect()
}

fn modulus_text(text: &str) -> String {
    format!("{:0>64}", text.trim_start_matches("0x"))
}

fn word_text(value: u64) -> String {
    format!("{value:064x}")
}

fn const_line(name: &str, value: String) -> String {
    format!("const {name} {value}")
}

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------

// -M^-1 mod 2^64 by Newton's iteration on the low word of M
fn negative_inverse(low: u64) -> u64 {
    let mut inverse: u64 = 1;
    for _ in 0..6 {
        inverse = inverse.wrapping_mul(2u64.wrapping_sub(low.wrapping_mul(inverse)));
    }
    assert_eq!(low.wrapping_mul(inverse), 1);
    inverse.wrapping_neg()
}

fn low_word<F: PrimeField<Repr = [u8; 32]>>() -> u64 {
    let below = (-F::ONE).to_repr();
    u64::from_le_bytes(below[..8].try_into().expect("word")) + 1
}

fn shift_right(bytes: &[u8; 32], bits: u32) -> [u8; 32] {
    let mut words = [0u64; 4];
    for (i, word) in words.iter_mut().enumerate() {
        *word = u64::from_le_bytes(bytes[8 * i..8 * i + 8].try_into().expect("word"));
    }
    let mut value = 0u128;
    let mut out = [0u8; 32];
    for i in (0..4).rev() {
        value = (value << 64) | u128::from(words[i]);
        out[8 * i..8 * i + 8].copy_from_slice(&((value >> bits) as u64).to_le_bytes());
        value &= (1u128 << bits) - 1;
    }
    out
}

fn montgomery_lines<F: PrimeField<Repr = [u8; 32]>>(prefix: &str) -> (Vec<String>, F) {
    let r1 = F::from(2).pow_vartime([256u64]);
    let r2 = r1.square();
    let r3 = r2 * r1;
    let lines = vec![
        const_line(&format!("{prefix}_r1"), number(&r1.to_repr())),
        const_line(&format!("{prefix}_r2"), number(&r2.to_repr())),
        const_line(&format!("{prefix}_r3"), number(&r3.to_repr())),
        const_line(&format!("{prefix}_nr2"), number(&(-r2).to_repr())),
        const_line(
            &format!("{prefix}_ninv"),
            word_text(negative_inverse(low_word::<F>())),
        ),
    ];
    (lines, r1)
}

fn constants() -> Vec<String> {
    let generator = pallas::Point::generator().to_affine();
    let coordinates = generator.coordinates().unwrap();
    let (gx, gy) = (*coordinates.x(), *coordinates.y());
    let b = gy.square() - gx.square() * gx;
    assert_eq!(b, pallas::Affine::b(), "b from the generator");
    let b3 = b.double() + b;

    let mut lines = vec![
        const_line("p", modulus_text(pallas::Base::MODULUS)),
        const_line("q", modulus_text(pallas::Scalar::MODULUS)),
        const_line("b", number(&b.to_repr())),
        const_line("b3", number(&b3.to_repr())),
        const_line("gx", number(&gx.to_repr())),
        const_line("gy", number(&gy.to_repr())),
    ];
    let (p_lines, r) = montgomery_lines::<pallas::Base>("p");
    lines.extend(p_lines);
    lines.extend(montgomery_lines::<pallas::Scalar>("q").0);
    for (name, value) in [("b_m", b), ("b3_m", b3), ("gx_m", gx), ("gy_m", gy)] {
        lines.push(const_line(name, number(&(value * r).to_repr())));
    }

    let two_adicity = pallas::Base::S;
    let t = shift_right(&(-pallas::Base::ONE).to_repr(), two_adicity);
    let root = pallas::Base::ROOT_OF_UNITY;
    let mut t_words = [0u64; 4];
    for (i, word) in t_words.iter_mut().enumerate() {
        *word = u64::from_le_bytes(t[8 * i..8 * i + 8].try_into().expect("word"));
    }
    assert_eq!(
        pallas::Base::MULTIPLICATIVE_GENERATOR.pow_vartime(t_words),
        root
    );
    lines.push(const_line(
        "p_inv_exp",
        number(&(-pallas::Base::from(2)).to_repr()),
    ));
    lines.push(const_line(
        "p_two_adicity",
        word_text(u64::from(two_adicity)),
    ));
    lines.push(const_line("p_t", number(&t)));
    lines.push(const_line("p_sqrt_exp", number(&shift_right(&t, 1))));
    lines.push(const_line("p_root", number(&root.to_repr())));
    lines.push(const_line("p_root_m", number(&(root * r).to_repr())));

    let step = root.pow_vartime([1u64 << (two_adicity - WINDOW_BITS)]);
    let mut roots = vec![pallas::Base::ONE];
    for _ in 1..WINDOW_ROOTS {
        roots.push(*roots.last().unwrap() * step);
    }
    for (i, value) in roots.iter().enumerate() {
        lines.push(const_line(
            &format!("p_root16_{i:02}"),
            number(&value.to_repr()),
        ));
    }
    for (i, value) in roots.iter().enumerate() {
        lines.push(const_line(
            &format!("p_root16_m_{i:02}"),
            number(&(*value * r).to_repr()),
        ));
    }
    lines
}

// -----------------------------------------------------------------------------
// Records
// -----------------------------------------------------------------------------

fn decode(text: &str) -> String {
    let bytes: [u8; 32] = parse_array(text);
    let mut masked = bytes;
    masked[31] &= 0x7f;
    if bool::from(pallas::Base::from_repr(masked).is_none()) {
        return format!("invalid {text} x_ge_p");
    }
    match Option::<pallas::Affine>::from(pallas::Affine::from_bytes(&bytes)) {
        None => format!("invalid {text} nonsquare"),
        Some(point) if bool::from(point.is_identity()) => format!("invalid {text} identity"),
        Some(point) => {
            let coordinates = point.coordinates().unwrap();
            assert_eq!(point.to_bytes(), bytes, "re-encoding");
            format!(
                "valid {text} {} {}",
                number(&coordinates.x().to_repr()),
                number(&coordinates.y().to_repr())
            )
        }
    }
}

fn point(text: &str) -> pallas::Point {
    Option::from(pallas::Point::from_bytes(&parse_array(text))).expect("valid point")
}

fn add(first: &str, second: &str) -> String {
    let sum = point(first) + point(second);
    format!("add {first} {second} {}", hex(&sum.to_bytes()))
}

fn mul(k: &str, base: &str) -> String {
    let mut wide = [0u8; 64];
    wide[..32].copy_from_slice(&parse_number::<32>(k));
    let scalar = pallas::Scalar::from_uniform_bytes(&wide);
    let product = point(base) * scalar;
    format!("mul {k} {base} {}", hex(&product.to_bytes()))
}

fn reduce(value: &str) -> String {
    let scalar = pallas::Scalar::from_uniform_bytes(&parse_number::<64>(value));
    format!("reduce {value} {}", number(&scalar.to_repr()))
}

fn main() {
    let stdin = io::stdin();
    let mut out = io::stdout().lock();
    for line in stdin.lock().lines() {
        let line = line.expect("read");
        let words: Vec<&str> = line.split_whitespace().collect();
        let lines = match words.as_slice() {
            [] => continue,
            ["const"] => constants(),
            ["decode", encoding] => vec![decode(encoding)],
            ["add", first, second] => vec![add(first, second)],
            ["mul", k, base] => vec![mul(k, base)],
            ["reduce", value] => vec![reduce(value)],
            _ => panic!("bad request: {line}"),
        };
        for text in lines {
            writeln!(out, "{text}").expect("write");
        }
    }
}
