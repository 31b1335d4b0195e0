// seq
