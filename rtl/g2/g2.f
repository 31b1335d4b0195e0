// g2
