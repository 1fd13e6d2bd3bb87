# Crafted far streams

Each `.stream` file describes one far page stream that the block must reject
for exactly one reason, and the error code it must log for it. The top-level
test `decoder_errors` builds the stream, stores it in a far slot with its
entry, reads the page from the host and checks the poisoned lines, the log
entry, the counter, the interrupt and the quarantine. A file is named by its
code, with an optional suffix for a second stream of the same code
(`ErrFmtInputOver.literals.stream`, for example). `+case=NAME` runs one
stream alone, and `+cases=FOLDER` reads the streams from another folder.

Streams are written as LZ4 sequences. Literal bytes are a fixed function of
their place in the stream, so every machine builds the same bytes and no
stream depends on the files of the build host.

| Line | Meaning |
|---|---|
| `code NAME` | the error code that must be logged, by its name in the register map |
| `seq L O M` | a sequence of `L` literals and a match of `M` bytes (at least 4) at offset `O` |
| `repeat N seq L O M` | the same sequence `N` times |
| `last L` | the last sequence, `L` literals and no match |
| `bytes H ...` | raw stream bytes in hex, for tokens and length fields that `seq` cannot write |
| `fill N` | `N` raw literal bytes |
| `good N` | output bytes decoded before the faulting sequence |
| `crc bad` | the entry carries the stream CRC with bit 0 flipped |
| `far_slverr B` | the far tier answers SLVERR on 32-byte beat `B` of the stream |

Text after `#` is a comment. `good` must fall where a `seq` or `last` ends,
ahead of any `bytes` or `fill`, because the test has liblz4 decode the
sequences up to that point to get the data of the lines before the fault.
Every line from `good / 64` on must be poisoned. A line before it comes back
with that data if the decoder had written it when it found the fault, so the
data lines form a run from line 0. The `ErrCrc` and `ErrFarSlverr` streams are
legal pages and every line is poisoned.

For example, `ErrFmtOffsetRange.stream` decodes 2,048 good bytes and then
asks for a match at offset 2,049:

```
code ErrFmtOffsetRange
seq 64 64 1984
seq 0 2049 4
seq 0 2048 2028
last 16
good 2048
```
