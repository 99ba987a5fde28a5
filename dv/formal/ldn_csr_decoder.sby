# Register decoder ordering, run from the repository root

[tasks]
reads
writes
cover

[options]
timeout 3600
reads: mode prove
writes: mode prove
cover: mode cover
cover: depth 24

[engines]
reads: abc pdr
writes: abc pdr
cover: smtbmc yices

[script]
reads: read_slang -F dv/formal/ldn_csr_decoder_formal.f --top ldn_csr_decoder_formal -G CHECK_WRITES=0
writes: read_slang -F dv/formal/ldn_csr_decoder_formal.f --top ldn_csr_decoder_formal -G CHECK_READS=0
cover: read_slang -F dv/formal/ldn_csr_decoder_formal.f --top ldn_csr_decoder_formal
prep -top ldn_csr_decoder_formal

[files]
rtl rtl
dv/formal dv/formal
