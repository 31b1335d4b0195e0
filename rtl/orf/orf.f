// orf
