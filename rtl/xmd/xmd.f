// xmd
