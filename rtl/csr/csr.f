// csr
